// ============================================================================
// tb_hsd_msg_first.sv : first transfers after reset, looped back
// ============================================================================

module tb_hsd_msg_first;
  import hsd_pkg::*;
  import hsd_msg_pkg::*;

  localparam int unsigned NCLS = 4;
  localparam int unsigned IQ_DEPTH = 8;
  localparam int unsigned RESET_EDGES = 16;
  localparam int unsigned RUN_EDGE = RESET_EDGES + 1;
  localparam int unsigned LAST_EDGE = 600;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic link_active = 1'b1;

  always #5 clk = !clk;

  logic                               msg_tx_valid;
  logic       [  1:0]                 msg_tx_class;
  logic       [511:0]                 msg_tx_data;
  logic       [  3:0]                 msg_tx_credit;
  logic                               msg_rx_valid;
  logic       [  1:0]                 msg_rx_class;
  logic       [511:0]                 msg_rx_data;
  logic       [  3:0]                 msg_rx_credit;
  logic                               st_tx_tvalid;
  logic                               st_tx_tready;
  logic       [511:0]                 st_tx_tdata;
  logic       [ 63:0]                 st_tx_tkeep;
  logic                               st_tx_tlast;
  logic                               st_rx_tvalid;
  logic                               st_rx_tready;
  logic       [511:0]                 st_rx_tdata;
  logic       [ 63:0]                 st_rx_tkeep;
  logic                               st_rx_tlast;
  logic       [  1:0]                 egr_valid;
  logic       [  1:0]                 egr_more;
  logic       [  1:0][           2:0] egr_count;
  chunk_t     [  1:0]                 egr_slots;
  logic       [  1:0]                 egr_take;
  logic                               ing_valid;
  chunk_tag_e                         ing_tag;
  chunk_t                             ing_chunk;
  logic       [  4:0]                 cred_req_valid;
  logic       [  4:0][CRED_REQ_W-1:0] cred_req_slots;
  logic       [  4:0][CRED_RET_W-1:0] cred_ret;
  logic       [  3:0]                 evt_msg_tx_disc;
  logic       [  3:0]                 evt_msg_rx_disc;
  logic                               evt_st_tx_disc;
  logic                               evt_st_rx_disc;

  hsd_msg u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_msg_tx_valid         (msg_tx_valid),
      .i_msg_tx_class         (msg_tx_class),
      .i_msg_tx_data          (msg_tx_data),
      .o_msg_tx_credit        (msg_tx_credit),
      .o_msg_rx_valid         (msg_rx_valid),
      .o_msg_rx_class         (msg_rx_class),
      .o_msg_rx_data          (msg_rx_data),
      .i_msg_rx_credit        (msg_rx_credit),
      .i_st_tx_tvalid         (st_tx_tvalid),
      .o_st_tx_tready         (st_tx_tready),
      .i_st_tx_tdata          (st_tx_tdata),
      .i_st_tx_tkeep          (st_tx_tkeep),
      .i_st_tx_tlast          (st_tx_tlast),
      .o_st_rx_tvalid         (st_rx_tvalid),
      .i_st_rx_tready         (st_rx_tready),
      .o_st_rx_tdata          (st_rx_tdata),
      .o_st_rx_tkeep          (st_rx_tkeep),
      .o_st_rx_tlast          (st_rx_tlast),
      .i_link_up              (1'b1),
      .i_link_active          (link_active),
      .i_link_clear           (1'b0),
      .o_egr_valid            (egr_valid),
      .o_egr_more             (egr_more),
      .o_egr_count            (egr_count),
      .o_egr_slots            (egr_slots),
      .i_egr_take             (egr_take),
      .i_egr_short            (1'b0),
      .i_ing_valid            (ing_valid),
      .i_ing_tag              (ing_tag),
      .i_ing_short            (1'b0),
      .i_ing_chunk            (ing_chunk),
      .o_cred_req_valid       (cred_req_valid),
      .o_cred_req_slots       (cred_req_slots),
      .i_cred_gnt             (cred_req_valid),
      .o_cred_ret             (cred_ret),
      .o_evt_msg_tx_discard   (evt_msg_tx_disc),
      .o_evt_msg_rx_discard   (evt_msg_rx_disc),
      .o_evt_stream_tx_discard(evt_st_tx_disc),
      .o_evt_stream_rx_discard(evt_st_rx_disc)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic logic [511:0] pattern(int unsigned seed);
    logic [511:0] d;
    for (int w = 0; w < 16; w++) d[32*w+:32] = (seed * 32'h9E37_79B9) ^ (w * 32'h85EB_CA6B);
    return d;
  endfunction

  // ==========================================================================
  // Stimulus and sampling, both at the falling edge
  // ==========================================================================

  // Everything below happens at the falling edge before rising edge
  // next_edge: inputs set there are sampled at that edge, and outputs seen
  // there are the values that the edge samples.
  int unsigned next_edge = 0;

  int unsigned credit_first[NCLS];
  int unsigned credit_count[NCLS];
  int unsigned fabric_credits[NCLS];
  int unsigned stream_edge = 0;
  int unsigned discards[NCLS];
  int unsigned other_discards = 0;
  int unsigned sent = 0;

  typedef struct {
    logic [1:0]   cls;
    logic [511:0] data;
  } msg_rec_t;

  msg_rec_t            expected           [NCLS] [$];
  msg_rec_t            delivered          [   $];
  int unsigned         delivered_edge     [   $];
  logic        [511:0] beat_data;
  bit                  beat_seen = 1'b0;

  // Loop the egress chunks back into the ingress, one cycle later
  logic                taken_valid = 1'b0;
  chunk_tag_e          taken_tag;
  chunk_t              taken_chunk;

  always @(negedge clk) begin
    ing_valid = taken_valid;
    ing_tag   = taken_valid ? taken_tag : TAG_NONE;
    ing_chunk = taken_valid ? taken_chunk : '0;
    egr_take  = '0;
    if (rst_n && egr_valid[0]) egr_take[0] = 1'b1;
    else if (rst_n && egr_valid[1]) egr_take[1] = 1'b1;
    taken_valid = egr_take != '0;
    taken_tag   = egr_take[0] ? TAG_MSG : TAG_STREAM;
    taken_chunk = egr_take[0] ? egr_slots[0] : egr_slots[1];
  end

  task automatic send_msg(int unsigned cls, int unsigned seed, bit expect_it);
    msg_rec_t m;
    m.cls        = 2'(cls);
    m.data       = pattern(seed);
    msg_tx_valid = 1'b1;
    msg_tx_class = m.cls;
    msg_tx_data  = m.data;
    if (expect_it) expected[cls].push_back(m);
    sent++;
  endtask

  initial begin
    rst_n         = 1'b0;
    msg_tx_valid  = 1'b0;
    msg_tx_class  = '0;
    msg_tx_data   = '0;
    msg_rx_credit = '0;
    st_tx_tvalid  = 1'b0;
    st_tx_tdata   = '0;
    st_tx_tkeep   = '0;
    st_tx_tlast   = 1'b0;
    st_rx_tready  = 1'b1;
    egr_take      = '0;
    ing_valid     = 1'b0;
    ing_tag       = TAG_NONE;
    ing_chunk     = '0;
    for (int c = 0; c < NCLS; c++) begin
      credit_first[c]   = 0;
      credit_count[c]   = 0;
      fabric_credits[c] = 0;
      discards[c]       = 0;
    end
    beat_data = pattern(1000);

    for (next_edge = 1; next_edge <= LAST_EDGE; next_edge++) begin
      @(negedge clk);
      #1;

      // Reset is sampled low at edges 1 to RESET_EDGES
      rst_n = (next_edge >= RUN_EDGE);

      // Outputs of a unit in reset, from the first edge on
      if (next_edge >= 2 && next_edge <= RUN_EDGE) begin
        expect_true(st_tx_tready === 1'b0, $sformatf("TREADY high before edge %0d", next_edge));
        expect_true(msg_tx_credit === '0, $sformatf("credit pulse before edge %0d", next_edge));
        expect_true(msg_rx_valid === 1'b0, $sformatf("message valid before edge %0d", next_edge));
        expect_true(st_rx_tvalid === 1'b0, $sformatf("TVALID high before edge %0d", next_edge));
      end

      // Ingress credits, taken by the fabric at the edge of their pulse
      for (int c = 0; c < NCLS; c++) begin
        if (msg_tx_credit[c] === 1'b1) begin
          if (credit_count[c] == 0) credit_first[c] = next_edge;
          credit_count[c]++;
          fabric_credits[c]++;
        end
      end
      for (int c = 0; c < NCLS; c++) if (evt_msg_tx_disc[c] === 1'b1) discards[c]++;
      if (next_edge >= 2 && (evt_msg_rx_disc !== '0 || evt_st_tx_disc !== 1'b0
                             || evt_st_rx_disc !== 1'b0))
        other_discards++;

      // Message egress
      if (msg_rx_valid === 1'b1) begin
        msg_rec_t m;
        m.cls  = msg_rx_class;
        m.data = msg_rx_data;
        delivered.push_back(m);
        delivered_edge.push_back(next_edge);
      end

      // Stream egress
      if (st_rx_tvalid === 1'b1 && st_rx_tready) begin
        expect_true(!beat_seen, "second stream beat delivered");
        expect_true(st_rx_tdata === beat_data && st_rx_tkeep === '1 && st_rx_tlast === 1'b1,
                    "stream beat changed on its way");
        beat_seen = 1'b1;
      end

      // Stream beat, presented from the start and held until taken
      if (stream_edge == 0) begin
        st_tx_tvalid = 1'b1;
        st_tx_tdata  = beat_data;
        st_tx_tkeep  = '1;
        st_tx_tlast  = 1'b1;
        if (st_tx_tready === 1'b1) stream_edge = next_edge;
      end else begin
        st_tx_tvalid = 1'b0;
      end

      // Messages. One of class 3 while the unit is in reset, one of class 2
      // at the first edge out of reset, before any credit: both are errors.
      msg_tx_valid = 1'b0;
      if (next_edge == RUN_EDGE - 4) send_msg(3, 1, 1'b0);
      if (next_edge == RUN_EDGE) send_msg(2, 2, 1'b0);

      // Two of class 0 and one of class 1 once the fabric holds the credits
      if (next_edge == RUN_EDGE + 20) begin
        send_msg(0, 10, 1'b1);
        fabric_credits[0]--;
      end
      if (next_edge == RUN_EDGE + 21) begin
        send_msg(1, 11, 1'b1);
        fabric_credits[1]--;
      end
      if (next_edge == RUN_EDGE + 22) begin
        send_msg(0, 12, 1'b1);
        fabric_credits[0]--;
      end

      // Egress credits: pulses in reset are lost, one at the first edge
      // out of reset counts, the next ones come late in the run
      msg_rx_credit = '0;
      if (next_edge >= 3 && next_edge < RUN_EDGE) msg_rx_credit = 4'b0011;
      if (next_edge == RUN_EDGE) msg_rx_credit = 4'b0001;
      if (next_edge == 400) msg_rx_credit = 4'b0011;
    end

    // Reset timing of the ports
    expect_true(stream_edge == RUN_EDGE + 1, $sformatf(
                "stream beat accepted at edge %0d, expected %0d", stream_edge, RUN_EDGE + 1));
    for (int c = 0; c < NCLS; c++) begin
      expect_true(
          credit_first[c] == RUN_EDGE + 1, $sformatf(
          "class %0d first credit at edge %0d, expected %0d", c, credit_first[c], RUN_EDGE + 1));
      expect_true(credit_count[c] == IQ_DEPTH + ((c < 2) ? 1 : 0) + ((c == 0) ? 1 : 0), $sformatf(
                  "class %0d returned %0d credits", c, credit_count[c]));
      expect_true(fabric_credits[c] == IQ_DEPTH, $sformatf(
                  "class %0d fabric ends with %0d credits", c, fabric_credits[c]));
    end
    expect_true(beat_seen, "stream beat never delivered");

    // The two messages sent without a credit are dropped, and the one sent
    // after reset is counted
    for (int c = 0; c < NCLS; c++) begin
      expect_true(discards[c] == ((c == 2) ? 1 : 0), $sformatf(
                  "class %0d: %0d message discards counted", c, discards[c]));
    end
    expect_true(other_discards == 0, $sformatf(
                "%0d cycles with a receive or stream discard", other_discards));

    // One egress credit of class 0 counted from reset: the first message
    // goes at once, the others wait for the credits at edge 400
    expect_true(delivered.size() == 3, $sformatf(
                "%0d messages delivered, expected 3", delivered.size()));
    if (delivered.size() == 3) begin
      expect_true(delivered_edge[0] < 400 && delivered_edge[1] > 400 && delivered_edge[2] > 400,
                  $sformatf(
                  "messages delivered at edges %0d, %0d and %0d",
                  delivered_edge[0],
                  delivered_edge[1],
                  delivered_edge[2]
                  ));
      foreach (delivered[i]) begin
        int unsigned c;
        c = delivered[i].cls;
        if (expected[c].size() == 0) begin
          fail($sformatf("unexpected message of class %0d", c));
        end else begin
          msg_rec_t e;
          e = expected[c].pop_front();
          expect_true(e.data === delivered[i].data, $sformatf("class %0d message data differs", c));
        end
      end
    end

    // The fabric is reset with the unit and may drop TVALID before TREADY, or
    // pulse credits at random, at the two edges before the unit reset.
    // Nothing it does there may be flagged. TREADY is held low by the link.
    repeat (20) begin
      @(negedge clk);
      #1;
      link_active   = 1'b0;
      st_tx_tvalid  = 1'b1;
      st_tx_tdata   = pattern($urandom);
      st_tx_tkeep   = '1;
      st_tx_tlast   = 1'b1;
      msg_rx_credit = '0;
      repeat (1 + $urandom % 4) @(negedge clk);
      #1;
      repeat (1 + $urandom % 2) begin
        st_tx_tvalid  = $urandom;
        msg_rx_credit = 4'($urandom);
        @(negedge clk);
        #1;
      end
      rst_n         = 1'b0;
      st_tx_tvalid  = 1'b0;
      msg_rx_credit = '0;
      repeat (4) @(negedge clk);
      #1;
      expect_true(st_tx_tready === 1'b0 && msg_tx_credit === '0, "ready or credit in reset");
      rst_n       = 1'b1;
      link_active = 1'b1;
    end

    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
