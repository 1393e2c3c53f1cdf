// ============================================================================
// hsd_axi_sub_wr.sv : subordinate write channels and W segmenting
// ============================================================================

module hsd_axi_sub_wr
  import hsd_pkg::*;
  import hsd_axi_pkg::*;
#(
    parameter  int unsigned AXI_ID_W    = 8,
    parameter  int unsigned AXI_ADDR_W  = 64,
    parameter  int unsigned AXI_USER_W  = 0,
    localparam int unsigned AXI_USER_PW = (AXI_USER_W > 0) ? AXI_USER_W : 1,
    localparam int unsigned NUM_IDS     = 1 << AXI_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_link_active,
    input logic i_link_clear,

    // AXI4 subordinate write channels
    input  logic  [   AXI_ID_W-1:0] i_awid,
    input  logic  [ AXI_ADDR_W-1:0] i_awaddr,
    input  logic  [            7:0] i_awlen,
    input  logic  [            2:0] i_awsize,
    input  logic  [            1:0] i_awburst,
    input  logic                    i_awlock,
    input  logic  [            3:0] i_awcache,
    input  logic  [            2:0] i_awprot,
    input  logic  [            3:0] i_awqos,
    input  logic  [            3:0] i_awregion,
    input  logic  [AXI_USER_PW-1:0] i_awuser,
    input  logic                    i_awvalid,
    output logic                    o_awready,
    input  data_t                   i_wdata,
    input  strb_t                   i_wstrb,
    input  logic                    i_wlast,
    input  logic                    i_wvalid,
    output logic                    o_wready,
    output logic  [   AXI_ID_W-1:0] o_bid,
    output logic  [            1:0] o_bresp,
    output logic                    o_bvalid,
    input  logic                    i_bready,

    // AW packets to the egress
    output logic     o_aw_valid,
    output axi_req_t o_aw_req,
    input  logic     i_aw_pop,

    // W segments to the egress
    output logic   o_wseg_valid,
    output w_seg_t o_wseg,
    input  logic   i_wseg_pop,
    output slot_t  o_wstrb_slot,
    input  logic   i_wstrb_pop,
    output logic   o_wbeat_valid,
    output data_t  o_wbeat,
    input  logic   i_wbeat_pop,

    // Write responses from the parser
    input logic   [                2:0] i_b_count,
    input axi_b_t [SLOTS_PER_CHUNK-1:0] i_b,

    // Transactions cut by a link-down
    output logic [6:0] o_evt_add
);

  localparam int unsigned PEND_W = $clog2(MAX_WRITES);
  localparam int unsigned OUT_W = $clog2(MAX_WRITES + 1);
  localparam int unsigned SEGQ_DEPTH = 8;
  localparam int unsigned STRQ_DEPTH = 2 * MAX_STRB_SLOTS;
  localparam int unsigned SEGB_CNT_W = $clog2(SEG_BUF_BEATS + 1);
  localparam int unsigned SEGQ_CNT_W = $clog2(SEGQ_DEPTH + 1);
  localparam int unsigned STRQ_CNT_W = $clog2(STRQ_DEPTH + 1);

  typedef logic [PEND_W-1:0] pend_ptr_t;
  typedef logic [OUT_W-1:0] out_cnt_t;

  // ==========================================================================
  // Link state
  // ==========================================================================

  logic link_down;
  logic link_ok;

  assign link_down = !i_link_up;
  assign link_ok   = i_link_up && i_link_active;

  // ==========================================================================
  // Port enable
  // ==========================================================================

  // Every ready output is qualified by this register, so no output is a
  // function of the reset input.
  logic port_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) port_en_r <= 1'b0;
    else port_en_r <= 1'b1;
  end

  // ==========================================================================
  // Writes waiting for their data
  // ==========================================================================

  // Entries in AW order until WLAST. A failed entry has its data dropped and
  // its SLVERR response made at WLAST.
  logic      [  AXI_ID_W-1:0] pend_id_r         [MAX_WRITES];
  logic      [MAX_WRITES-1:0] pend_fail_r;
  pend_ptr_t                  pend_head_r;
  pend_ptr_t                  pend_tail_r;
  out_cnt_t                   pend_count_r;
  out_cnt_t                   pend_fail_count_r;
  out_cnt_t                   wr_out_r;
  logic                       scan_act_r;
  logic                       scan_sel_r;
  logic      [  AXI_ID_W-1:0] scan_id_r;

  logic                       aw_fifo_full;
  logic                       aw_fifo_empty;
  logic                       aw_hs;
  logic                       w_hs;
  logic                       head_fail;
  logic      [  AXI_ID_W-1:0] head_id;
  logic                       w_fwd;
  logic                       wlast_fail;
  logic                       seg_room;
  logic                       b_hs;

  assign head_fail = pend_fail_r[pend_head_r];
  assign head_id = pend_id_r[pend_head_r];

  assign o_awready = port_en_r && !i_link_clear && !scan_act_r
                     && (wr_out_r < out_cnt_t'(MAX_WRITES))
                     && (link_down || (link_ok && !aw_fifo_full && (pend_fail_count_r == '0)));

  assign o_wready = port_en_r && !i_link_clear && (pend_count_r != '0)
                    && (head_fail ? (link_down || link_ok) : (link_ok && seg_room));

  assign aw_hs = i_awvalid && o_awready;
  assign w_hs = i_wvalid && o_wready;
  assign w_fwd = w_hs && !head_fail;
  assign wlast_fail = w_hs && head_fail && i_wlast;

  always_ff @(posedge i_clk) begin
    if (aw_hs) pend_id_r[pend_tail_r] <= i_awid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_fail_r       <= '0;
      pend_head_r       <= '0;
      pend_tail_r       <= '0;
      pend_count_r      <= '0;
      pend_fail_count_r <= '0;
    end else begin
      if (i_link_clear) begin
        pend_fail_r       <= '1;
        pend_fail_count_r <= pend_count_r;
      end else begin
        if (aw_hs) pend_fail_r[pend_tail_r] <= link_down;
        pend_fail_count_r <= pend_fail_count_r + out_cnt_t'(aw_hs && link_down)
                             - out_cnt_t'(wlast_fail);
      end
      if (aw_hs) pend_tail_r <= pend_tail_r + 1'b1;
      if (w_hs && i_wlast) pend_head_r <= pend_head_r + 1'b1;
      pend_count_r <= pend_count_r + out_cnt_t'(aw_hs) - out_cnt_t'(w_hs && i_wlast);
    end
  end

  // ==========================================================================
  // AW packets
  // ==========================================================================

  axi_req_t aw_req;

  always_comb begin
    aw_req        = '0;
    aw_req.id     = id_t'(i_awid);
    aw_req.addr   = ADDR_MAX_W'(i_awaddr);
    aw_req.len    = i_awlen;
    aw_req.size   = i_awsize;
    aw_req.burst  = i_awburst;
    aw_req.lock   = i_awlock;
    aw_req.cache  = i_awcache;
    aw_req.prot   = i_awprot;
    aw_req.qos    = i_awqos;
    aw_req.region = i_awregion;
    if (AXI_USER_W > 0) aw_req.user = USER_MAX_W'(i_awuser);
  end

  hsd_fifo #(
      .DEPTH(4),
      .WIDTH($bits(axi_req_t))
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_link_clear),
      .i_push (aw_hs && !link_down),
      .i_data (aw_req),
      .o_full (aw_fifo_full),
      .i_pop  (i_aw_pop),
      .o_data (o_aw_req),
      .o_empty(aw_fifo_empty),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_aw_valid = !aw_fifo_empty;

  // ==========================================================================
  // W segments
  // ==========================================================================

  // A forwarded beat enters the beat buffer at its handshake, while its
  // strobes and WLAST wait one cycle in a stage register before the segment
  // logic sees them. WREADY reserves queue room for what the segment logic
  // pushes in the same cycle, so a staged beat is always taken.
  logic                        beat_valid_r;
  strb_t                       beat_strb_r;
  logic                        beat_last_r;
  logic       [  AXI_ID_W-1:0] beat_id_r;
  logic       [           4:0] seg_beats_r;
  beat_mask_t                  seg_partial_r;
  logic       [           3:0] seg_pairs_r;
  logic                        half_valid_r;
  strb_t                       half_r;
  logic                        segq_full;
  logic                        segq_empty;
  logic       [SEGQ_CNT_W-1:0] segq_count;
  logic                        strq_full;
  logic                        strq_empty;
  logic       [STRQ_CNT_W-1:0] strq_count;
  logic       [SEGB_CNT_W-1:0] segb_count;
  logic                        close_ok;
  logic                        partial_beat;
  logic                        seg_close;
  logic                        pair_push;
  slot_t                       pair_data;
  w_seg_t                      seg_desc;
  logic       [           4:0] beats_after;
  beat_mask_t                  partial_after;
  logic       [           3:0] pairs_after;
  logic                        half_valid_after;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_valid_r <= 1'b0;
    else beat_valid_r <= w_fwd;
  end

  always_ff @(posedge i_clk) begin
    if (w_fwd) begin
      beat_strb_r <= i_wstrb;
      beat_last_r <= i_wlast;
      beat_id_r   <= head_id;
    end
  end

  assign close_ok = !segq_full && !strq_full;
  assign seg_room     = (int'(segq_count) + int'(seg_close) < SEGQ_DEPTH)
                        && (int'(strq_count) + int'(pair_push) < STRQ_DEPTH)
                        && (int'(segb_count) < SEG_BUF_BEATS);
  assign partial_beat = (beat_strb_r != '1);

  // A segment closes at 16 beats, at WLAST, or in a cycle without a beat
  always_comb begin
    beats_after      = seg_beats_r;
    partial_after    = seg_partial_r;
    pairs_after      = seg_pairs_r;
    half_valid_after = half_valid_r;
    pair_push        = 1'b0;
    pair_data        = {half_r, half_r};
    seg_close        = 1'b0;
    if (beat_valid_r) begin
      beats_after = seg_beats_r + 1'b1;
      if (partial_beat) begin
        partial_after[seg_beats_r[3:0]] = 1'b1;
        if (half_valid_r) begin
          pair_push        = 1'b1;
          pair_data        = {beat_strb_r, half_r};
          pairs_after      = seg_pairs_r + 1'b1;
          half_valid_after = 1'b0;
        end else begin
          half_valid_after = 1'b1;
        end
      end
      seg_close = (beats_after == 5'(SEG_BEATS)) || beat_last_r;
    end else begin
      seg_close = (seg_beats_r != '0) && close_ok;
    end
    if (seg_close && half_valid_after) begin
      pair_push   = 1'b1;
      pair_data   = {{STRB_W{1'b0}}, (beat_valid_r && partial_beat) ? beat_strb_r : half_r};
      pairs_after = pairs_after + 1'b1;
    end
    seg_desc.partial    = partial_after;
    seg_desc.strb_slots = pairs_after;
    seg_desc.last       = beat_valid_r && beat_last_r;
    seg_desc.beats_m1   = 4'(beats_after - 5'd1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      seg_beats_r   <= '0;
      seg_partial_r <= '0;
      seg_pairs_r   <= '0;
      half_valid_r  <= 1'b0;
    end else if (seg_close) begin
      seg_beats_r   <= '0;
      seg_partial_r <= '0;
      seg_pairs_r   <= '0;
      half_valid_r  <= 1'b0;
    end else begin
      seg_beats_r   <= beats_after;
      seg_partial_r <= partial_after;
      seg_pairs_r   <= pairs_after;
      half_valid_r  <= half_valid_after;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r && partial_beat && !half_valid_r) half_r <= beat_strb_r;
  end

  hsd_fifo #(
      .DEPTH(SEGQ_DEPTH),
      .WIDTH($bits(w_seg_t))
  ) u_seg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_link_clear),
      .i_push (seg_close && !i_link_clear),
      .i_data (seg_desc),
      .o_full (segq_full),
      .i_pop  (i_wseg_pop),
      .o_data (o_wseg),
      .o_empty(segq_empty),
      .o_count(segq_count)
  );

  assign o_wseg_valid = !segq_empty;

  hsd_fifo #(
      .DEPTH(STRQ_DEPTH),
      .WIDTH(SLOT_W)
  ) u_strb_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_link_clear),
      .i_push (pair_push && !i_link_clear),
      .i_data (pair_data),
      .o_full (strq_full),
      .i_pop  (i_wstrb_pop),
      .o_data (o_wstrb_slot),
      .o_empty(strq_empty),
      .o_count(strq_count)
  );

  hsd_axi_ramq #(
      .DEPTH (SEG_BUF_BEATS),
      .DATA_W(DATA_W),
      .SIDE_W(1)
  ) u_beat_buf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_link_clear),
      .i_push     (w_fwd),
      .i_push_data(i_wdata),
      .i_push_side(1'b0),
      .o_count    (segb_count),
      .i_pop      (i_wbeat_pop),
      .o_valid    (o_wbeat_valid),
      .o_data     (o_wbeat),
      // Beats of a segment carry no side fields
      /* verilator lint_off PINCONNECTEMPTY */
      .o_side     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Responses awaited per ID
  // ==========================================================================

  // Forwarded writes with all their data taken and no response yet. On a
  // link-down the scan answers each of them with SLVERR. Responses of one ID
  // carry nothing but the ID, so their order among SLVERRs is immaterial.
  // The lowest waiting ID is found in groups, so the search is two short
  // priority chains rather than one over every ID.
  localparam int unsigned SCAN_GROUP = (NUM_IDS < 16) ? NUM_IDS : 16;
  localparam int unsigned SCAN_GROUPS = NUM_IDS / SCAN_GROUP;
  localparam int unsigned GROUP_IDX_W = $clog2(SCAN_GROUP);
  localparam int unsigned GROUPS_IDX_W = (SCAN_GROUPS > 1) ? $clog2(SCAN_GROUPS) : 1;

  logic [       OUT_W-1:0]                  done_count_r   [NUM_IDS];
  logic [     NUM_IDS-1:0]                  done_nonzero_r;
  logic [ SCAN_GROUPS-1:0]                  group_any;
  logic [ SCAN_GROUPS-1:0][GROUP_IDX_W-1:0] group_first;
  logic [GROUPS_IDX_W-1:0]                  first_group;
  logic                                     scan_found;
  logic [    AXI_ID_W-1:0]                  scan_first;
  logic                                     scan_push;

  always_comb begin
    for (int g = 0; g < SCAN_GROUPS; g++) begin
      group_any[g]   = |done_nonzero_r[g*SCAN_GROUP+:SCAN_GROUP];
      group_first[g] = '0;
      for (int k = SCAN_GROUP - 1; k >= 0; k--) begin
        if (done_nonzero_r[g*SCAN_GROUP+k]) group_first[g] = GROUP_IDX_W'(k);
      end
    end
    first_group = '0;
    for (int g = SCAN_GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) first_group = GROUPS_IDX_W'(g);
    end
    scan_found = |group_any;
    scan_first = AXI_ID_W'(int'(first_group) * SCAN_GROUP + int'(group_first[first_group]));
  end

  // The scan leaves a lane free for a SLVERR made at WLAST in the same
  // cycle, so it does not wait on the W handshake.
  assign scan_push = scan_act_r && scan_sel_r && (i_b_count < 3'(SLOTS_PER_CHUNK - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int x = 0; x < NUM_IDS; x++) done_count_r[x] <= '0;
      done_nonzero_r <= '0;
    end else begin
      for (int x = 0; x < NUM_IDS; x++) begin
        logic [      2:0] dec;
        logic [OUT_W-1:0] count_nxt;
        dec = 3'(scan_push && (scan_id_r == AXI_ID_W'(x)));
        for (int l = 0; l < SLOTS_PER_CHUNK; l++) begin
          if (3'(l) < i_b_count && i_b[l].id[AXI_ID_W-1:0] == AXI_ID_W'(x)) dec = dec + 1'b1;
        end
        count_nxt = done_count_r[x]
                    + OUT_W'(beat_valid_r && beat_last_r && (beat_id_r == AXI_ID_W'(x)))
                    - OUT_W'(dec);
        done_count_r[x]   <= count_nxt;
        done_nonzero_r[x] <= (count_nxt != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_act_r <= 1'b0;
      scan_sel_r <= 1'b0;
      scan_id_r  <= '0;
    end else if (i_link_clear) begin
      scan_act_r <= 1'b1;
      scan_sel_r <= 1'b0;
    end else if (scan_act_r) begin
      if (!scan_sel_r) begin
        if (scan_found) begin
          scan_sel_r <= 1'b1;
          scan_id_r  <= scan_first;
        end else begin
          scan_act_r <= 1'b0;
        end
      end else if (scan_push) begin
        scan_sel_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // B queue and output
  // ==========================================================================

  logic   [                2:0] bq_push_count;
  axi_b_t [SLOTS_PER_CHUNK-1:0] bq_push_data;
  logic                         bq_valid;
  axi_b_t                       bq_head;
  logic                         bq_pop;
  logic                         bvalid_r;
  axi_b_t                       b_out_r;

  always_comb begin
    axi_b_t fail_b;
    axi_b_t scan_b;
    fail_b        = '{resp: RESP_SLVERR, id: id_t'(head_id)};
    scan_b        = '{resp: RESP_SLVERR, id: id_t'(scan_id_r)};
    bq_push_data  = i_b;
    bq_push_count = i_b_count;
    if (wlast_fail) begin
      bq_push_data[bq_push_count[1:0]] = fail_b;
      bq_push_count                    = bq_push_count + 1'b1;
    end
    if (scan_push) begin
      bq_push_data[bq_push_count[1:0]] = scan_b;
      bq_push_count                    = bq_push_count + 1'b1;
    end
  end

  hsd_axi_mwq #(
      .DEPTH(MAX_WRITES),
      .WIDTH($bits(axi_b_t))
  ) u_b_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (1'b0),
      .i_push_count(bq_push_count),
      .i_push_data (bq_push_data),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop       (bq_pop),
      .o_valid     (bq_valid),
      .o_data      (bq_head)
  );

  assign bq_pop = bq_valid && (!bvalid_r || i_bready);
  assign b_hs   = bvalid_r && i_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      wr_out_r <= '0;
    end else begin
      if (bq_pop) bvalid_r <= 1'b1;
      else if (i_bready) bvalid_r <= 1'b0;
      wr_out_r <= wr_out_r + out_cnt_t'(aw_hs) - out_cnt_t'(b_hs);
    end
  end

  always_ff @(posedge i_clk) begin
    if (bq_pop) b_out_r <= bq_head;
  end

  assign o_bvalid  = bvalid_r;
  assign o_bid     = b_out_r.id[AXI_ID_W-1:0];
  assign o_bresp   = b_out_r.resp;

  // Cut writes: those still taking data at the link-down, then each scan hit
  assign o_evt_add = i_link_clear ? 7'(pend_count_r - pend_fail_count_r) : 7'(scan_push);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The unit reset follows the fabric reset by up to two edges, and a master
  // in reset drops AWVALID, so a drop is an error only when no unit reset
  // follows it.
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_awvalid && !o_awready ##1 !i_awvalid |-> ##[1:2] !i_rst_n)
  else $error("hsd_axi_sub_wr: AWVALID dropped before AWREADY");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ))
  else $error("hsd_axi_sub_wr: B changed before BREADY");
  a_out_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(wr_out_r) <= MAX_WRITES)
  else $error("hsd_axi_sub_wr: more writes outstanding than allowed");
  a_pend_le_out :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) pend_count_r <= wr_out_r)
  else $error("hsd_axi_sub_wr: pending writes exceed outstanding writes");
  a_b_lanes :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    int'(i_b_count) + int'(wlast_fail) <= SLOTS_PER_CHUNK)
  else $error("hsd_axi_sub_wr: response lanes overrun");
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (i_b_count != 3'd0) |-> (done_count_r[i_b[0].id[AXI_ID_W-1:0]] != '0))
  else $error("hsd_axi_sub_wr: response for an ID with no write awaiting one");
  a_strb_pop :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wstrb_pop |-> !strq_empty)
  else $error("hsd_axi_sub_wr: strobe slot taken while absent");
  a_seg_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    beat_valid_r |-> (seg_beats_r < 5'(SEG_BEATS)))
  else $error("hsd_axi_sub_wr: segment overrun");
`endif

endmodule
