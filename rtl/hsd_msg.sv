// ============================================================================
// hsd_msg.sv : message interface and stream channel
// ============================================================================

module hsd_msg
  import hsd_pkg::*;
  import hsd_msg_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_msg_tx_valid,
    input  logic       [  1:0]                 i_msg_tx_class,
    input  logic       [511:0]                 i_msg_tx_data,
    output logic       [  3:0]                 o_msg_tx_credit,
    output logic                               o_msg_rx_valid,
    output logic       [  1:0]                 o_msg_rx_class,
    output logic       [511:0]                 o_msg_rx_data,
    input  logic       [  3:0]                 i_msg_rx_credit,
    input  logic                               i_st_tx_tvalid,
    output logic                               o_st_tx_tready,
    input  logic       [511:0]                 i_st_tx_tdata,
    input  logic       [ 63:0]                 i_st_tx_tkeep,
    input  logic                               i_st_tx_tlast,
    output logic                               o_st_rx_tvalid,
    input  logic                               i_st_rx_tready,
    output logic       [511:0]                 o_st_rx_tdata,
    output logic       [ 63:0]                 o_st_rx_tkeep,
    output logic                               o_st_rx_tlast,
    input  logic                               i_link_up,
    input  logic                               i_link_active,
    input  logic                               i_link_clear,
    output logic       [  1:0]                 o_egr_valid,
    output logic       [  1:0]                 o_egr_more,
    output logic       [  1:0][           2:0] o_egr_count,
    output chunk_t     [  1:0]                 o_egr_slots,
    input  logic       [  1:0]                 i_egr_take,
    input  logic                               i_egr_short,
    input  logic                               i_ing_valid,
    input  chunk_tag_e                         i_ing_tag,
    input  logic                               i_ing_short,
    input  chunk_t                             i_ing_chunk,
    output logic       [  4:0]                 o_cred_req_valid,
    output logic       [  4:0][CRED_REQ_W-1:0] o_cred_req_slots,
    input  logic       [  4:0]                 i_cred_gnt,
    output logic       [  4:0][CRED_RET_W-1:0] o_cred_ret,
    output logic       [  3:0]                 o_evt_msg_tx_discard,
    output logic       [  3:0]                 o_evt_msg_rx_discard,
    output logic                               o_evt_stream_tx_discard,
    output logic                               o_evt_stream_rx_discard
);

  localparam int unsigned EGR_MSG = 0;
  localparam int unsigned EGR_STREAM = 1;
  localparam int unsigned CRED_STREAM = NUM_MSG_CLASSES;
  localparam int unsigned EGR_DEPTH = 32;
  localparam int unsigned MSG_IQ = 8;
  localparam int unsigned ST_BUF = 32;
  localparam int unsigned DISC_W = 10;
  localparam int unsigned MTX_DISC_W = $clog2(MSG_IQ + 2);
  localparam int unsigned STX_DISC_W = $clog2(ST_BUF + 1);

  // ==========================================================================
  // Port enable
  // ==========================================================================

  // Qualifies TREADY and the credit pulses, so that no ready or credit output
  // follows the reset input within a cycle
  logic port_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r <= 1'b0;
    end else begin
      port_en_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Message transmit
  // ==========================================================================

  logic                                         mtx_wr_valid;
  logic   [                2:0]                 mtx_wr_count;
  chunk_t                                       mtx_wr_slots;
  logic   [                3:0]                 mtx_wr_end;
  logic                                         mtx_wr_ready;
  logic   [NUM_MSG_CLASSES-1:0][MTX_DISC_W-1:0] mtx_discard;

  hsd_msg_tx #(
      .IQ_DEPTH(MSG_IQ)
  ) u_msg_tx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_active   (i_link_active),
      .i_link_clear    (i_link_clear),
      .i_port_en       (port_en_r),
      .i_msg_valid     (i_msg_tx_valid),
      .i_msg_class     (i_msg_tx_class),
      .i_msg_data      (i_msg_tx_data),
      .o_msg_credit    (o_msg_tx_credit),
      .o_cred_req_valid(o_cred_req_valid[NUM_MSG_CLASSES-1:0]),
      .o_cred_req_slots(o_cred_req_slots[NUM_MSG_CLASSES-1:0]),
      .i_cred_gnt      (i_cred_gnt[NUM_MSG_CLASSES-1:0]),
      .o_wr_valid      (mtx_wr_valid),
      .o_wr_count      (mtx_wr_count),
      .o_wr_slots      (mtx_wr_slots),
      .o_wr_end        (mtx_wr_end),
      .i_wr_ready      (mtx_wr_ready),
      .o_discard       (mtx_discard)
  );

  hsd_slot_queue #(
      .DEPTH(EGR_DEPTH)
  ) u_msg_egr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_link_clear),
      .i_wr_valid   (mtx_wr_valid),
      .i_wr_count   (mtx_wr_count),
      .i_wr_slots   (mtx_wr_slots),
      .i_wr_end     (mtx_wr_end),
      .o_wr_ready   (mtx_wr_ready),
      .o_chunk_valid(o_egr_valid[EGR_MSG]),
      .o_chunk_more (o_egr_more[EGR_MSG]),
      .o_chunk_count(o_egr_count[EGR_MSG]),
      .o_chunk_slots(o_egr_slots[EGR_MSG]),
      .i_chunk_take (i_egr_take[EGR_MSG]),
      .i_chunk_short(i_egr_short)
  );

  // ==========================================================================
  // Stream transmit
  // ==========================================================================

  logic                    stx_wr_valid;
  logic   [           2:0] stx_wr_count;
  chunk_t                  stx_wr_slots;
  logic   [           3:0] stx_wr_end;
  logic                    stx_wr_ready;
  logic   [STX_DISC_W-1:0] stx_discard;

  hsd_msg_stx #(
      .BUF_DEPTH(ST_BUF)
  ) u_st_tx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_active   (i_link_active),
      .i_link_clear    (i_link_clear),
      .i_port_en       (port_en_r),
      .i_tvalid        (i_st_tx_tvalid),
      .o_tready        (o_st_tx_tready),
      .i_tdata         (i_st_tx_tdata),
      .i_tkeep         (i_st_tx_tkeep),
      .i_tlast         (i_st_tx_tlast),
      .o_cred_req_valid(o_cred_req_valid[CRED_STREAM]),
      .o_cred_req_slots(o_cred_req_slots[CRED_STREAM]),
      .i_cred_gnt      (i_cred_gnt[CRED_STREAM]),
      .o_wr_valid      (stx_wr_valid),
      .o_wr_count      (stx_wr_count),
      .o_wr_slots      (stx_wr_slots),
      .o_wr_end        (stx_wr_end),
      .i_wr_ready      (stx_wr_ready),
      .o_discard       (stx_discard)
  );

  hsd_slot_queue #(
      .DEPTH(EGR_DEPTH)
  ) u_st_egr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_link_clear),
      .i_wr_valid   (stx_wr_valid),
      .i_wr_count   (stx_wr_count),
      .i_wr_slots   (stx_wr_slots),
      .i_wr_end     (stx_wr_end),
      .o_wr_ready   (stx_wr_ready),
      .o_chunk_valid(o_egr_valid[EGR_STREAM]),
      .o_chunk_more (o_egr_more[EGR_STREAM]),
      .o_chunk_count(o_egr_count[EGR_STREAM]),
      .o_chunk_slots(o_egr_slots[EGR_STREAM]),
      .i_chunk_take (i_egr_take[EGR_STREAM]),
      .i_chunk_short(i_egr_short)
  );

  // ==========================================================================
  // Message receive
  // ==========================================================================

  logic mun_hdr_valid;
  slot_t mun_hdr;
  logic mun_beat_valid;
  chunk_t mun_beat;
  slot_t mun_beat_hdr;
  // Message beats need no packet end, every message is one beat
  /* verilator lint_off UNUSEDSIGNAL */
  logic mun_beat_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mun_first_valid;
  logic mun_first_cleared;
  slot_t mun_first_hdr;
  logic [NUM_MSG_CLASSES-1:0] mrx_pop;

  hsd_msg_unpack u_msg_unpack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_link_clear),
      .i_valid        (i_ing_valid && (i_ing_tag == TAG_MSG)),
      .i_short        (i_ing_short),
      .i_slots        (i_ing_chunk),
      .o_first_valid  (mun_first_valid),
      .o_first_cleared(mun_first_cleared),
      .o_first_hdr    (mun_first_hdr),
      .o_hdr_valid    (mun_hdr_valid),
      .o_hdr          (mun_hdr),
      .o_beat_valid   (mun_beat_valid),
      .o_beat         (mun_beat),
      .o_beat_hdr     (mun_beat_hdr),
      .o_beat_pkt_last(mun_beat_last)
  );

  hsd_msg_rx u_msg_rx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_clear(i_link_clear),
      .i_hdr_valid (mun_hdr_valid),
      .i_hdr       (mun_hdr),
      .i_beat_valid(mun_beat_valid),
      .i_beat      (mun_beat),
      .i_beat_hdr  (mun_beat_hdr),
      .o_msg_valid (o_msg_rx_valid),
      .o_msg_class (o_msg_rx_class),
      .o_msg_data  (o_msg_rx_data),
      .i_msg_credit(i_msg_rx_credit),
      .o_cred_ret  (o_cred_ret[NUM_MSG_CLASSES-1:0]),
      .o_pop       (mrx_pop)
  );

  // ==========================================================================
  // Stream receive
  // ==========================================================================

  logic   sun_hdr_valid;
  // Stream headers matter only for their credit, their fields ride with the beats
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t  sun_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   sun_beat_valid;
  chunk_t sun_beat;
  slot_t  sun_beat_hdr;
  logic   sun_beat_last;
  logic   sun_first_valid;
  logic   sun_first_cleared;
  // The stream has one class, so the header of its first slot is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t  sun_first_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   srx_pop;

  hsd_msg_unpack u_st_unpack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_link_clear),
      .i_valid        (i_ing_valid && (i_ing_tag == TAG_STREAM)),
      .i_short        (i_ing_short),
      .i_slots        (i_ing_chunk),
      .o_first_valid  (sun_first_valid),
      .o_first_cleared(sun_first_cleared),
      .o_first_hdr    (sun_first_hdr),
      .o_hdr_valid    (sun_hdr_valid),
      .o_hdr          (sun_hdr),
      .o_beat_valid   (sun_beat_valid),
      .o_beat         (sun_beat),
      .o_beat_hdr     (sun_beat_hdr),
      .o_beat_pkt_last(sun_beat_last)
  );

  hsd_msg_srx u_st_rx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_clear   (i_link_clear),
      .i_hdr_valid    (sun_hdr_valid),
      .i_beat_valid   (sun_beat_valid),
      .i_beat         (sun_beat),
      .i_beat_hdr     (sun_beat_hdr),
      .i_beat_pkt_last(sun_beat_last),
      .o_tvalid       (o_st_rx_tvalid),
      .i_tready       (i_st_rx_tready),
      .o_tdata        (o_st_rx_tdata),
      .o_tkeep        (o_st_rx_tkeep),
      .o_tlast        (o_st_rx_tlast),
      .o_cred_ret     (o_cred_ret[CRED_STREAM]),
      .o_pop          (srx_pop)
  );

  // ==========================================================================
  // Egress queue contents
  // ==========================================================================

  // Every message or beat written to an egress queue is listed with the
  // position of its first slot until the transmitter takes that slot. From
  // then on it is no longer counted by the sender at a link clear.
  localparam int unsigned ITEMS = EGR_DEPTH / SLOTS_PER_BEAT;
  localparam int unsigned POS_W = $clog2(2 * EGR_DEPTH);
  localparam int unsigned ITEM_PTR_W = $clog2(ITEMS);
  localparam int unsigned ITEM_CNT_W = $clog2(ITEMS + 1);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [ITEM_PTR_W-1:0] item_ptr_t;
  typedef logic [ITEM_CNT_W-1:0] item_cnt_t;

  logic      [1:0]                      egr_wr_valid;
  logic      [1:0]                      egr_wr_ready;
  logic      [1:0][                2:0] egr_wr_count;
  chunk_t    [1:0]                      egr_wr_slots;
  item_cnt_t [1:0][NUM_MSG_CLASSES-1:0] egr_untaken;

  assign egr_wr_valid = {stx_wr_valid, mtx_wr_valid};
  assign egr_wr_ready = {stx_wr_ready, mtx_wr_ready};
  assign egr_wr_count = {stx_wr_count, mtx_wr_count};
  assign egr_wr_slots = {stx_wr_slots, mtx_wr_slots};

  for (genvar e = 0; e < 2; e++) begin : g_egr_items
    pos_t                            wr_pos_r;
    pos_t                            rd_pos_r;
    msg_cls_t                        pkt_cls_r;
    pos_t      [          ITEMS-1:0] item_pos_r;
    msg_cls_t  [          ITEMS-1:0] item_cls_r;
    item_ptr_t                       head_r;
    item_ptr_t                       tail_r;
    item_cnt_t                       fill_r;
    item_cnt_t [NUM_MSG_CLASSES-1:0] untaken_r;

    logic                            wr_fire;
    logic                            head_wr;
    logic                            item_wr;
    msg_cls_t                        item_cls;
    // Only the class of a written header is needed
    /* verilator lint_off UNUSEDSIGNAL */
    msg_head_t                       wr_head;
    /* verilator lint_on UNUSEDSIGNAL */
    logic      [                2:0] consumed;
    pos_t                            head_dist;
    logic                            head_taken;

    assign wr_fire  = egr_wr_valid[e] && egr_wr_ready[e];
    assign head_wr  = wr_fire && (egr_wr_count[e] == 3'd1);
    assign item_wr  = wr_fire && (egr_wr_count[e] == 3'(SLOTS_PER_BEAT));
    assign wr_head  = msg_head_t'(egr_wr_slots[e][0]);
    assign item_cls = (e == EGR_MSG) ? pkt_cls_r : '0;

    // Slots taken, as the queue counts them
    always_comb begin
      consumed = 3'd0;
      if (i_egr_take[e]) begin
        if (i_egr_short && (o_egr_count[e] == 3'd4)) consumed = 3'd3;
        else consumed = o_egr_count[e];
      end
    end

    // A take starts at most one item, because items are four slots long
    assign head_dist  = item_pos_r[head_r] - rd_pos_r;
    assign head_taken = (fill_r != '0) && (POS_W'(consumed) > head_dist);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_link_clear) begin
        wr_pos_r  <= '0;
        rd_pos_r  <= '0;
        pkt_cls_r <= '0;
        head_r    <= '0;
        tail_r    <= '0;
        fill_r    <= '0;
        untaken_r <= '0;
      end else begin
        if (wr_fire) wr_pos_r <= wr_pos_r + POS_W'(egr_wr_count[e]);
        rd_pos_r <= rd_pos_r + POS_W'(consumed);
        if (head_wr) pkt_cls_r <= wr_head.cls;
        if (item_wr) tail_r <= tail_r + 1'b1;
        if (head_taken) head_r <= head_r + 1'b1;
        fill_r <= fill_r + item_cnt_t'(item_wr) - item_cnt_t'(head_taken);
        for (int c = 0; c < NUM_MSG_CLASSES; c++) begin
          untaken_r[c] <= untaken_r[c]
                          + item_cnt_t'(item_wr && (item_cls == msg_cls_t'(c)))
                          - item_cnt_t'(head_taken && (item_cls_r[head_r] == msg_cls_t'(c)));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (item_wr) begin
        item_pos_r[tail_r] <= wr_pos_r;
        item_cls_r[tail_r] <= item_cls;
      end
    end

    assign egr_untaken[e] = untaken_r;

`ifndef SYNTHESIS
    a_item_room :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
      item_wr |-> (int'(fill_r) < ITEMS) || head_taken)
    else $error("hsd_msg: egress item list %0d overflow", e);
    a_head_ahead :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
      (fill_r != '0) |-> (int'(head_dist) < EGR_DEPTH))
    else $error("hsd_msg: egress item %0d head behind the read position", e);
`endif
  end

  // ==========================================================================
  // Receive side contents
  // ==========================================================================

  // A message or beat is held from its first received slot until it is read
  // from its receive queue. The unpackers report first slots one cycle after
  // their chunk, and those of the clear cycle itself on their own flag.
  localparam int unsigned MRX_HELD_W = $clog2(MSG_RXQ_DEPTH + 8);
  localparam int unsigned SRX_HELD_W = $clog2(ST_RXQ_DEPTH + 8);

  typedef logic [MRX_HELD_W-1:0] mrx_held_t;
  typedef logic [SRX_HELD_W-1:0] srx_held_t;

  // Only the class of a first slot's header is needed
  /* verilator lint_off UNUSEDSIGNAL */
  msg_head_t                       mun_first_head;
  /* verilator lint_on UNUSEDSIGNAL */

  logic      [NUM_MSG_CLASSES-1:0] mrx_first;
  logic      [NUM_MSG_CLASSES-1:0] mrx_clear_first;
  logic      [NUM_MSG_CLASSES-1:0] mrx_pop_r;
  mrx_held_t [NUM_MSG_CLASSES-1:0] mrx_held_r;
  mrx_held_t [NUM_MSG_CLASSES-1:0] mrx_held_nxt;
  logic                            srx_pop_r;
  srx_held_t                       srx_held_r;
  srx_held_t                       srx_held_nxt;

  assign mun_first_head = msg_head_t'(mun_first_hdr);

  always_comb begin
    for (int c = 0; c < NUM_MSG_CLASSES; c++) begin
      mrx_first[c]       = mun_first_valid && (mun_first_head.cls == msg_cls_t'(c));
      mrx_clear_first[c] = mun_first_cleared && (mun_first_head.cls == msg_cls_t'(c));
      mrx_held_nxt[c]    = mrx_held_r[c] + mrx_held_t'(mrx_first[c]) - mrx_held_t'(mrx_pop_r[c]);
    end
    srx_held_nxt = srx_held_r + srx_held_t'(sun_first_valid) - srx_held_t'(srx_pop_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrx_pop_r  <= '0;
      mrx_held_r <= '0;
      srx_pop_r  <= 1'b0;
      srx_held_r <= '0;
    end else begin
      mrx_pop_r  <= mrx_pop;
      mrx_held_r <= i_link_clear ? '0 : mrx_held_nxt;
      srx_pop_r  <= srx_pop;
      srx_held_r <= i_link_clear ? '0 : srx_held_nxt;
    end
  end

  // ==========================================================================
  // Discard events
  // ==========================================================================

  // Each counter keeps a backlog and pulses once per item, one item per cycle
  logic [NUM_MSG_CLASSES-1:0][DISC_W-1:0] mtx_back_r;
  logic [NUM_MSG_CLASSES-1:0][DISC_W-1:0] mrx_back_r;
  logic [         DISC_W-1:0]             stx_back_r;
  logic [         DISC_W-1:0]             srx_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mtx_back_r <= '0;
      mrx_back_r <= '0;
      stx_back_r <= '0;
      srx_back_r <= '0;
    end else begin
      for (int c = 0; c < NUM_MSG_CLASSES; c++) begin
        mtx_back_r[c] <= mtx_back_r[c] + DISC_W'(mtx_discard[c])
                         + (i_link_clear ? DISC_W'(egr_untaken[EGR_MSG][c]) : '0)
                         - DISC_W'(mtx_back_r[c] != '0);
        mrx_back_r[c] <= mrx_back_r[c] + DISC_W'(mrx_clear_first[c])
                         + (i_link_clear ? DISC_W'(mrx_held_nxt[c]) : '0)
                         - DISC_W'(mrx_back_r[c] != '0);
      end
      stx_back_r <= stx_back_r + DISC_W'(stx_discard)
                    + (i_link_clear ? DISC_W'(egr_untaken[EGR_STREAM][0]) : '0)
                    - DISC_W'(stx_back_r != '0);
      srx_back_r <= srx_back_r + DISC_W'(sun_first_cleared)
                    + (i_link_clear ? DISC_W'(srx_held_nxt) : '0)
                    - DISC_W'(srx_back_r != '0);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_MSG_CLASSES; c++) begin
      o_evt_msg_tx_discard[c] = (mtx_back_r[c] != '0);
      o_evt_msg_rx_discard[c] = (mrx_back_r[c] != '0);
    end
  end

  assign o_evt_stream_tx_discard = (stx_back_r != '0);
  assign o_evt_stream_rx_discard = (srx_back_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_active_up :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_link_active |-> i_link_up)
  else $error("hsd_msg: link active while not up");
  a_class_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_msg_rx_valid |-> !$isunknown(
      o_msg_rx_class
  ))
  else $error("hsd_msg: message class unknown");
  for (genvar c = 0; c < NUM_MSG_CLASSES; c++) begin : g_assert_class
    a_disc_room :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      (mtx_back_r[c] < DISC_W'(1000)) && (mrx_back_r[c] < DISC_W'(1000)))
    else $error("hsd_msg: class %0d discard backlog near overflow", c);
    a_held_range :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      int'(mrx_held_r[c]) <= MSG_RXQ_DEPTH + 4)
    else $error("hsd_msg: class %0d receive count out of range", c);
    if (c != 0) begin : g_stream_one_class
      a_stream_class :
      assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) egr_untaken[EGR_STREAM][c] == '0)
      else $error("hsd_msg: stream item of a message class");
    end
  end
  a_stream_room :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (stx_back_r < DISC_W'(1000)) && (srx_back_r < DISC_W'(1000)))
  else $error("hsd_msg: stream discard backlog near overflow");
  a_stream_held_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(srx_held_r) <= ST_RXQ_DEPTH + 4)
  else $error("hsd_msg: stream receive count out of range");
`endif

endmodule
