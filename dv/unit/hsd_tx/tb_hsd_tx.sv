// ============================================================================
// tb_hsd_tx.sv : transmit lane pattern and flit schedule testbench
// ============================================================================

module tb_hsd_tx;
  import hsd_pkg::*;
  import hsd_tb_lfsr_pkg::*;

  import "DPI-C" function int unsigned hsd_zlib_crc32(
    input bit [2047:0] data,
    input int nbytes
  );

  localparam longint unsigned WATCHDOG = 100_000;
  localparam int unsigned LAST_BASE = BEAT_BYTES * (BEATS_PER_FLIT - 1);

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  tx_pattern_e                     pattern;
  logic                            half;
  logic                            link_clear;
  logic        [NUM_PROTOCOLS-1:0] egr_take;
  logic                            egr_short;
  logic                            beat_pre;
  beat_idx_t                       beat_pre_idx;
  logic                            new_beat_valid;
  beat_idx_t                       new_beat_idx;
  beat_t                           new_beat;
  logic                            new_flit_end;
  logic                            new_flit_data;
  flit_tags_t                      new_flit_tags;
  logic                            ack_valid;
  seq_t                            ack_seq;
  logic                            nak_req;
  logic                            nak_sent;
  logic                            sel_mode;
  logic                            nak_sel;
  seq_t                            rp_seq;
  cred_field_t                     cred_field;
  logic                            cred_taken;
  data_words_t                     tx_logical;
  phy_words_t                      tx_pattern_word;

  hsd_tx u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_wrr_weight      ('0),
      .i_pattern         (pattern),
      .i_half            (half),
      .i_link_clear      (link_clear),
      .i_egr_valid       ('0),
      .i_egr_more        ('0),
      .i_egr_count       ('0),
      .i_egr_slots       ('0),
      .o_egr_take        (egr_take),
      .o_egr_short       (egr_short),
      .i_rp_mode         (RP_NULL),
      .i_rp_seq          (rp_seq),
      .i_rp_beat         ('1),
      .i_rp_tags         ('1),
      .o_beat_pre        (beat_pre),
      .o_beat_pre_idx    (beat_pre_idx),
      .o_new_beat_valid  (new_beat_valid),
      .o_new_beat_idx    (new_beat_idx),
      .o_new_beat        (new_beat),
      .o_new_flit_end    (new_flit_end),
      .o_new_flit_data   (new_flit_data),
      .o_new_flit_tags   (new_flit_tags),
      .i_ack_valid       (ack_valid),
      .i_ack_seq         (ack_seq),
      .i_nak_req         (nak_req),
      .o_nak_sent        (nak_sent),
      .i_cred_field      (cred_field),
      .o_cred_field_taken(cred_taken),
      .o_tx_logical      (tx_logical),
      .o_tx_pattern_word (tx_pattern_word),
      .i_sel_mode        (sel_mode),
      .i_nak_sel         (nak_sel)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  longint unsigned checks = 0;
  int unsigned     cycles = 3000;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction


  // ==========================================================================
  // Pattern model
  // ==========================================================================

  // The PRBS generators start from their seeds at reset and advance one word
  // per cycle. A training block starts at word 0 with count 0 whenever the
  // pattern turns to training blocks.
  lfsr_t       prbs                   [NUM_PHY_LANES];
  phy_words_t  exp_pattern;
  int unsigned tb_word = 0;
  int unsigned tb_count = 0;
  tx_pattern_e last_pattern = PAT_OFF;

  task automatic pattern_model();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      word_t prbs_word;
      prbs_word = ref_word(prbs[p]);
      unique case (pattern)
        PAT_OFF:  exp_pattern[p] = '0;
        PAT_PRBS: exp_pattern[p] = prbs_word;
        PAT_FLIT: exp_pattern[p] = prbs_word;
        default: begin
          if (tb_word == 0) exp_pattern[p] = COMMA_WORD;
          else if (tb_word == 1) exp_pattern[p] = {TBLOCK_TAG, 5'(p), 8'(tb_count)};
          else exp_pattern[p] = prbs_word;
        end
      endcase
      prbs[p] = ref_advance(prbs[p]);
    end
    if (pattern == PAT_TBLOCK) begin
      tb_word++;
      if (tb_word == TBLOCK_WORDS) begin
        tb_word  = 0;
        tb_count = (tb_count + 1) % 256;
      end
    end else begin
      tb_word  = 0;
      tb_count = 0;
    end
  endtask

  // ==========================================================================
  // Flit lane monitor
  // ==========================================================================

  lfsr_t                    scr                    [NUM_DATA_LANES];
  bit                       framed = 1'b0;
  int unsigned              pos = 0;
  int unsigned              flits_since = 0;
  logic            [2047:0] flit;
  longint unsigned          flits = 0;
  longint unsigned          markers = 0;
  longint unsigned          first_marker_delay = 0;
  longint unsigned          flit_start = 0;
  logic            [  31:0] exp_hdr_q              [             $];
  logic            [  31:0] exp_cred_q             [             $];
  bit                       running = 1'b0;
  tx_pattern_e              pattern_d = PAT_OFF;
  longint unsigned          quiet_until = 0;

  function automatic int unsigned lanes_on();
    return half ? NUM_HALF_LANES : NUM_DATA_LANES;
  endfunction

  task automatic flit_monitor();
    bit all_marker;
    all_marker = 1'b1;
    for (int l = 0; l < int'(lanes_on()); l++) if (tx_logical[l] != MARKER_WORD) all_marker = 1'b0;
    for (int l = int'(lanes_on()); l < NUM_DATA_LANES; l++) begin
      if (tx_logical[l] != '0) fail($sformatf("unused logical lane %0d not zero", l));
    end

    // A link clear abandons the flit on the lanes
    if (link_clear) quiet_until = cycle + 2;
    if (link_clear || cycle < quiet_until) begin
      framed = 1'b0;
      return;
    end
    if (pattern_d != PAT_FLIT) begin
      framed = 1'b0;
      if (tx_logical != '0) fail("logical lanes not zero outside flit mode");
      return;
    end
    if (!framed) begin
      if (all_marker) begin
        framed      = 1'b1;
        pos         = 0;
        flits_since = 0;
        markers++;
        for (int l = 0; l < NUM_DATA_LANES; l++) scr[l] = ref_seed(l);
        if (first_marker_delay == 0) first_marker_delay = cycle - flit_start;
        exp_hdr_q.delete();
        exp_cred_q.delete();
      end else if (tx_logical != '0) begin
        fail("flit lanes busy before the first marker");
      end
      return;
    end
    if (pos == 0 && flits_since == MARKER_INTERVAL) begin
      if (!all_marker) fail("marker missing");
      markers++;
      flits_since = 0;
      for (int l = 0; l < NUM_DATA_LANES; l++) scr[l] = ref_seed(l);
      return;
    end

    for (int l = 0; l < int'(lanes_on()); l++) begin
      int unsigned b;
      b = half ? 64 * (pos / 2) + 32 * (pos % 2) + 4 * l : 64 * pos + 4 * l;
      flit[8*b+:32] = tx_logical[l] ^ ref_word(scr[l]);
      scr[l] = ref_advance(scr[l]);
    end
    pos++;
    if (pos == (half ? 8 : 4)) begin
      logic [2047:0] bytes;
      pos = 0;
      flits++;
      flits_since++;
      checks++;
      if (flit[8*LAST_BASE-1:0] != '0 || flit[8*LAST_BASE+:8*HDR_BYTE] != '0) begin
        fail("null flit with payload");
      end
      bytes = flit;
      if (flit[8*(LAST_BASE+CRC0_BYTE)+:32] != hsd_zlib_crc32(bytes, 128)) fail("CRC0 wrong");
      bytes = flit >> 1024;
      if (flit[8*(LAST_BASE+CRC1_BYTE)+:32] != hsd_zlib_crc32(bytes, 120)) fail("CRC1 wrong");
      if (exp_hdr_q.size() == 0) begin
        fail("flit without a beat 3 slot");
      end else begin
        logic [31:0] h;
        logic [31:0] c;
        h = exp_hdr_q.pop_front();
        c = exp_cred_q.pop_front();
        if (flit[8*(LAST_BASE+HDR_BYTE)+:32] != h) begin
          fail($sformatf("header %h, expected %h", flit[8*(LAST_BASE+HDR_BYTE)+:32], h));
        end
        if (flit[8*(LAST_BASE+CRED_BYTE)+:32] != c) fail("credit field wrong");
      end
    end
  endtask

  // ==========================================================================
  // Beat schedule checks
  // ==========================================================================

  bit              pre_d = 1'b0;
  beat_idx_t       pre_idx_d = '0;
  bit              clear_d = 1'b0;
  longint unsigned last_pre = 0;
  beat_idx_t       next_idx = '0;
  bit              in_flit = 1'b0;
  seq_t            flit_seq = '0;

  task automatic schedule_check();
    // Beat pre pulses in index order, one cycle or two apart inside a flit
    if (beat_pre) begin
      checks++;
      if (beat_pre_idx != next_idx)
        fail($sformatf("beat pre %0d, expected %0d", beat_pre_idx, next_idx));
      if (in_flit && beat_pre_idx != 2'd0 && cycle - last_pre != (half ? 2 : 1)) begin
        fail("beat pre spacing wrong inside a flit");
      end
      next_idx = beat_pre_idx + 1'b1;
      in_flit  = (beat_pre_idx != 2'd3);
      last_pre = cycle;
    end else if (in_flit && !link_clear && cycle - last_pre > (half ? 2 : 1)) begin
      fail("flit stopped before its last beat");
      in_flit = 1'b0;
    end
    if (link_clear) begin
      in_flit  = 1'b0;
      next_idx = '0;
    end

    // Beat 3 takes the credit field and carries the NAK. A link clear in the
    // cycle of its pre pulse drops the beat.
    if (cred_taken != (pre_d && pre_idx_d == 2'd3 && !clear_d)) begin
      fail("credit field taken outside beat 3");
    end
    if (nak_sent != (cred_taken && nak_req)) fail("NAK sent does not follow beat 3");
    if (cred_taken) begin
      flit_hdr_t h;
      h           = '0;
      h.ack_valid = ack_valid;
      h.ack       = ack_valid ? ack_seq : '0;
      h.nak       = nak_req;
      h.sel       = nak_req && nak_sel;
      // Every flit here is a null flit, numbered only in selective mode
      h.seq       = sel_mode ? flit_seq : '0;
      exp_hdr_q.push_back(h);
      exp_cred_q.push_back(cred_field);
    end
    if (egr_take != '0 || new_beat_valid) fail("null mode took a chunk");
    // At full width a flit starts in the cycle that closes the one before
    if (beat_pre && beat_pre_idx == 2'd0) flit_seq = rp_seq;
    pre_d     = beat_pre;
    pre_idx_d = beat_pre_idx;
    clear_d   = link_clear;
  endtask

  // ==========================================================================
  // Clocked processes
  // ==========================================================================


  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    if (!rst_n) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) prbs[p] = ref_seed(p);
      exp_pattern = '0;
      tb_word     = 0;
      tb_count    = 0;
      in_flit     = 1'b0;
      next_idx    = '0;
      pre_d       = 1'b0;
      framed      = 1'b0;
    end else begin
      checks++;
      if (running && tx_pattern_word != exp_pattern) begin
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          if (tx_pattern_word[p] != exp_pattern[p]) begin
            fail($sformatf(
                 "lane %0d pattern word %h, expected %h", p, tx_pattern_word[p], exp_pattern[p]));
          end
        end
      end
      if (running) begin
        flit_monitor();
        schedule_check();
      end
      pattern_model();
    end
    pattern_d = pattern;
  end

  always @(negedge clk) begin
    if (cred_taken || $urandom % 7 == 0) cred_field = cred_field_t'($urandom);
    ack_valid = ($urandom % 4) != 0;
    ack_seq   = 8'($urandom);
    if ($urandom % 16 == 0) nak_req = !nak_req;
    if (nak_sent) nak_req = 1'b0;
    nak_sel = $urandom % 2;
    rp_seq  = seq_t'($urandom);
  end

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  task automatic run_pattern(tx_pattern_e p, int unsigned n);
    pattern = p;
    if (p == PAT_FLIT) flit_start = cycle;
    repeat (n) @(negedge clk);
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    half       = $test$plusargs("half");
    sel_mode   = $test$plusargs("sel");
    rst_n      = 1'b0;
    link_clear = 1'b0;
    pattern    = PAT_OFF;
    nak_req    = 1'b0;
    cred_field = '0;
    repeat (8) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    run_pattern(PAT_OFF, 20);
    run_pattern(PAT_PRBS, 100);
    run_pattern(PAT_TBLOCK, 100);
    run_pattern(PAT_FLIT, cycles);

    // Training blocks in the middle of a flit, then flits again
    run_pattern(PAT_TBLOCK, 37 + $urandom % 8);
    run_pattern(PAT_FLIT, 400 + $urandom % 8);

    // Link clear in the middle of a flit
    link_clear = 1'b1;
    @(negedge clk);
    link_clear = 1'b0;
    repeat (300 + $urandom % 8) @(negedge clk);

    // Reset under flits, flits right after it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_pattern(PAT_FLIT, 300);
    run_pattern(PAT_PRBS, 50);

    $display("RESULT flits %0d markers %0d first marker %0d cycles after flit mode, checks %0d",
             flits, markers, first_marker_delay, checks);
    if (markers < 4 || flits < 100) fail("too few flits or markers");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
