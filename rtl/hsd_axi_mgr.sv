// ============================================================================
// hsd_axi_mgr.sv : manager request queues and response segmenting
// ============================================================================

module hsd_axi_mgr
  import hsd_pkg::*;
  import hsd_axi_pkg::*;
#(
    parameter  int unsigned AXI_ID_W    = 8,
    parameter  int unsigned AXI_ADDR_W  = 64,
    parameter  int unsigned AXI_USER_W  = 0,
    localparam int unsigned AXI_USER_PW = (AXI_USER_W > 0) ? AXI_USER_W : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_active,
    input logic i_link_clear,

    // AXI4 manager
    output logic  [   AXI_ID_W-1:0] o_awid,
    output logic  [ AXI_ADDR_W-1:0] o_awaddr,
    output logic  [            7:0] o_awlen,
    output logic  [            2:0] o_awsize,
    output logic  [            1:0] o_awburst,
    output logic                    o_awlock,
    output logic  [            3:0] o_awcache,
    output logic  [            2:0] o_awprot,
    output logic  [            3:0] o_awqos,
    output logic  [            3:0] o_awregion,
    output logic  [AXI_USER_PW-1:0] o_awuser,
    output logic                    o_awvalid,
    input  logic                    i_awready,
    output data_t                   o_wdata,
    output strb_t                   o_wstrb,
    output logic                    o_wlast,
    output logic                    o_wvalid,
    input  logic                    i_wready,
    input  logic  [   AXI_ID_W-1:0] i_bid,
    input  logic  [            1:0] i_bresp,
    input  logic                    i_bvalid,
    output logic                    o_bready,
    output logic  [   AXI_ID_W-1:0] o_arid,
    output logic  [ AXI_ADDR_W-1:0] o_araddr,
    output logic  [            7:0] o_arlen,
    output logic  [            2:0] o_arsize,
    output logic  [            1:0] o_arburst,
    output logic                    o_arlock,
    output logic  [            3:0] o_arcache,
    output logic  [            2:0] o_arprot,
    output logic  [            3:0] o_arqos,
    output logic  [            3:0] o_arregion,
    output logic  [AXI_USER_PW-1:0] o_aruser,
    output logic                    o_arvalid,
    input  logic                    i_arready,
    input  logic  [   AXI_ID_W-1:0] i_rid,
    input  data_t                   i_rdata,
    input  logic  [            1:0] i_rresp,
    input  logic                    i_rlast,
    input  logic                    i_rvalid,
    output logic                    o_rready,

    // Requests from the parser
    input logic     [                2:0] i_aw_count,
    input axi_req_t [SLOTS_PER_CHUNK-1:0] i_aw_req,
    input logic     [                2:0] i_ar_count,
    input axi_req_t [SLOTS_PER_CHUNK-1:0] i_ar_req,
    input logic                           i_w_valid,
    input data_t                          i_w_data,
    input w_side_t                        i_w_side,

    // R segments to the egress
    output logic   o_rseg_valid,
    output r_seg_t o_rseg,
    input  logic   i_rseg_pop,
    output logic   o_rbeat_valid,
    output data_t  o_rbeat,
    input  logic   i_rbeat_pop,

    // B packets to the egress
    output logic   o_b_valid,
    output axi_b_t o_b,
    input  logic   i_b_pop,

    // Slots freed from the request queues
    output logic [2:0] o_wr_ret,
    output logic       o_rd_ret,

    // Responses discarded after a link-down
    output logic [1:0] o_evt_add
);

  localparam int unsigned WLEN_DEPTH = 16;
  localparam int unsigned OUT_W = 16;
  localparam int unsigned RSEGQ_DEPTH = 8;
  localparam int unsigned SEGB_CNT_W = $clog2(SEG_BUF_BEATS + 1);

  // ==========================================================================
  // Port enable
  // ==========================================================================

  // Every ready output is qualified by this register, so no output is a
  // function of the reset input. The link state is registered for the two
  // ready outputs, so that neither follows an input in the same cycle.
  logic port_en_r;
  logic link_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r     <= 1'b0;
      link_active_r <= 1'b0;
    end else begin
      port_en_r     <= 1'b1;
      link_active_r <= i_link_active && !i_link_clear;
    end
  end

  // ==========================================================================
  // Request queues
  // ==========================================================================

  logic     awq_valid;
  axi_req_t awq_head;
  logic     awq_pop;
  logic     arq_valid;
  axi_req_t arq_head;
  logic     arq_pop;
  logic     wdq_valid;
  data_t    wdq_data;
  w_side_t  wdq_side;
  logic     wdq_pop;

  hsd_axi_mwq #(
      .DEPTH(AWQ_DEPTH),
      .WIDTH($bits(axi_req_t))
  ) u_aw_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_link_clear),
      .i_push_count(i_aw_count),
      .i_push_data (i_aw_req),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop       (awq_pop),
      .o_valid     (awq_valid),
      .o_data      (awq_head)
  );

  hsd_axi_mwq #(
      .DEPTH(ARQ_DEPTH),
      .WIDTH($bits(axi_req_t))
  ) u_ar_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_link_clear),
      .i_push_count(i_ar_count),
      .i_push_data (i_ar_req),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop       (arq_pop),
      .o_valid     (arq_valid),
      .o_data      (arq_head)
  );

  hsd_axi_ramq #(
      .DEPTH (WDQ_BEATS),
      .DATA_W(DATA_W),
      .SIDE_W($bits(w_side_t))
  ) u_wdq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_link_clear),
      .i_push     (i_w_valid && !i_link_clear),
      .i_push_data(i_w_data),
      .i_push_side(i_w_side),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop      (wdq_pop),
      .o_valid    (wdq_valid),
      .o_data     (wdq_data),
      .o_side     (wdq_side)
  );

  // ==========================================================================
  // AW issue
  // ==========================================================================

  // A drain follows every link-down. While it runs, nothing new is issued,
  // bursts whose AWVALID was asserted are finished with zero-strobe beats,
  // and every response is discarded.
  logic                 awvalid_r;
  axi_req_t             aw_r;
  logic                 wr_drain_r;
  logic     [OUT_W-1:0] wr_out_r;
  logic                 wlen_full;
  logic                 wlen_empty;
  logic     [      7:0] wlen_head;
  logic                 aw_hs;
  logic                 b_hs;
  logic     [      7:0] wbeat_r;
  logic                 w_load;
  logic                 wlast_load;
  logic                 w_fill;

  assign aw_hs = awvalid_r && i_awready;
  assign awq_pop = awq_valid && (!awvalid_r || i_awready) && !wr_drain_r && i_link_active
                   && !i_link_clear && !wlen_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (awq_pop) begin
      awvalid_r <= 1'b1;
    end else if (i_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (awq_pop) aw_r <= awq_head;
  end

  hsd_fifo #(
      .DEPTH(WLEN_DEPTH),
      .WIDTH(8)
  ) u_wlen_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (awq_pop),
      .i_data (awq_head.len),
      .o_full (wlen_full),
      .i_pop  (wlast_load),
      .o_data (wlen_head),
      .o_empty(wlen_empty),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // W issue
  // ==========================================================================

  // Beats are loaded into a two-entry output queue whose head is on the
  // port, so the load depends on registers only and not on WREADY. At a
  // link-down the beat waiting behind the head becomes a fill beat, because
  // only the beat already on the port may still carry real data.
  localparam int unsigned WOUT_DEPTH = 2;

  logic                   wvalid_r;
  logic  [           1:0] wout_count_r;
  logic                   wout_head_r;
  data_t                  wout_data_r    [WOUT_DEPTH];
  strb_t                  wout_strb_r    [WOUT_DEPTH];
  logic  [WOUT_DEPTH-1:0] wout_last_r;
  logic  [           1:0] wout_count_nxt;
  logic                   wout_tail;
  logic                   w_take;

  // A burst is served only after its AW has entered the AW register
  assign w_fill = wr_drain_r;
  assign w_load     = (wout_count_r != 2'(WOUT_DEPTH)) && !wlen_empty && (w_fill || wdq_valid)
                      && !(i_link_clear && !w_fill);
  assign wdq_pop = w_load && !w_fill;
  assign wlast_load = w_load && (wbeat_r == wlen_head);
  assign w_take = wvalid_r && i_wready;
  assign wout_tail = wout_head_r ^ wout_count_r[0];
  assign wout_count_nxt = wout_count_r + 2'(w_load) - 2'(w_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r     <= 1'b0;
      wout_count_r <= '0;
      wout_head_r  <= 1'b0;
      wbeat_r      <= '0;
    end else begin
      wvalid_r     <= (wout_count_nxt != '0);
      wout_count_r <= wout_count_nxt;
      if (w_take) wout_head_r <= !wout_head_r;
      if (w_load) wbeat_r <= wlast_load ? 8'd0 : wbeat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < WOUT_DEPTH; e++) begin
      if (w_load && (wout_tail == 1'(e))) begin
        wout_data_r[e] <= w_fill ? '0 : wdq_data;
        wout_strb_r[e] <= w_fill ? '0 : wdq_side.strb;
        wout_last_r[e] <= wlast_load;
      end else if (i_link_clear && (wout_head_r != 1'(e))) begin
        wout_data_r[e] <= '0;
        wout_strb_r[e] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_drain_r <= 1'b0;
      wr_out_r   <= '0;
    end else begin
      if (i_link_clear) wr_drain_r <= 1'b1;
      else if (wr_drain_r && !awvalid_r && wlen_empty && !wvalid_r && (wr_out_r == '0))
        wr_drain_r <= 1'b0;
      wr_out_r <= wr_out_r + OUT_W'(aw_hs) - OUT_W'(b_hs);
    end
  end

  assign o_awvalid  = awvalid_r;
  assign o_awid     = aw_r.id[AXI_ID_W-1:0];
  assign o_awaddr   = aw_r.addr[AXI_ADDR_W-1:0];
  assign o_awlen    = aw_r.len;
  assign o_awsize   = aw_r.size;
  assign o_awburst  = aw_r.burst;
  assign o_awlock   = aw_r.lock;
  assign o_awcache  = aw_r.cache;
  assign o_awprot   = aw_r.prot;
  assign o_awqos    = aw_r.qos;
  assign o_awregion = aw_r.region;
  assign o_awuser   = (AXI_USER_W > 0) ? AXI_USER_PW'(aw_r.user) : '0;
  assign o_wvalid   = wvalid_r;
  assign o_wdata    = wout_data_r[wout_head_r];
  assign o_wstrb    = wout_strb_r[wout_head_r];
  assign o_wlast    = wout_last_r[wout_head_r];

  // ==========================================================================
  // B responses
  // ==========================================================================

  // A response taken in the cycle of a link clear belongs to the drain that
  // follows, so it is discarded and counted like one taken during the drain.
  logic   bfifo_full;
  logic   bfifo_empty;
  axi_b_t b_in;
  logic   b_discard;

  assign b_in      = '{resp: i_bresp, id: id_t'(i_bid)};

  assign o_bready  = port_en_r && (wr_drain_r || (link_active_r && !bfifo_full));
  assign b_hs      = i_bvalid && o_bready;
  assign b_discard = b_hs && (wr_drain_r || i_link_clear);

  hsd_fifo #(
      .DEPTH(4),
      .WIDTH($bits(axi_b_t))
  ) u_b_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_link_clear),
      .i_push (b_hs && !b_discard),
      .i_data (b_in),
      .o_full (bfifo_full),
      .i_pop  (i_b_pop),
      .o_data (o_b),
      .o_empty(bfifo_empty),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_b_valid = !bfifo_empty;

  // ==========================================================================
  // AR issue
  // ==========================================================================

  logic                 arvalid_r;
  axi_req_t             ar_r;
  logic                 rd_drain_r;
  logic     [OUT_W-1:0] rd_out_r;
  logic                 ar_hs;
  logic                 r_hs;

  assign ar_hs = arvalid_r && i_arready;
  assign arq_pop = arq_valid && (!arvalid_r || i_arready) && !rd_drain_r && i_link_active
                   && !i_link_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (arq_pop) begin
      arvalid_r <= 1'b1;
    end else if (i_arready) begin
      arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arq_pop) ar_r <= arq_head;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_drain_r <= 1'b0;
      rd_out_r   <= '0;
    end else begin
      if (i_link_clear) rd_drain_r <= 1'b1;
      else if (rd_drain_r && !arvalid_r && (rd_out_r == '0)) rd_drain_r <= 1'b0;
      rd_out_r <= rd_out_r + OUT_W'(ar_hs) - OUT_W'(r_hs && i_rlast);
    end
  end

  assign o_arvalid  = arvalid_r;
  assign o_arid     = ar_r.id[AXI_ID_W-1:0];
  assign o_araddr   = ar_r.addr[AXI_ADDR_W-1:0];
  assign o_arlen    = ar_r.len;
  assign o_arsize   = ar_r.size;
  assign o_arburst  = ar_r.burst;
  assign o_arlock   = ar_r.lock;
  assign o_arcache  = ar_r.cache;
  assign o_arprot   = ar_r.prot;
  assign o_arqos    = ar_r.qos;
  assign o_arregion = ar_r.region;
  assign o_aruser   = (AXI_USER_W > 0) ? AXI_USER_PW'(ar_r.user) : '0;

  // ==========================================================================
  // R segments
  // ==========================================================================

  // Beats enter a register stage first, so RREADY depends on registered
  // state only. One segment carries beats of one ID: a staged beat of
  // another ID waits one cycle while the open segment is closed. A cycle
  // with no staged beat closes the open segment as a pause.
  logic                         stage_valid_r;
  id_t                          stage_id_r;
  data_t                        stage_data_r;
  logic   [           1:0]      stage_resp_r;
  logic                         stage_last_r;
  logic   [           4:0]      seg_beats_r;
  id_t                          seg_id_r;
  logic   [ SEG_BEATS-1:0][1:0] seg_resp_r;
  logic                         rsegq_full;
  logic                         rsegq_empty;
  logic   [SEGB_CNT_W-1:0]      rbuf_count;
  logic                         seg_open_r;
  logic                         id_differs_r;
  logic                         id_switch;
  logic                         seg_room;
  logic                         stage_load;
  logic                         stage_take;
  logic                         seg_close;
  r_seg_t                       seg_desc;
  logic   [           4:0]      beats_after;

  // seg_open_r equals (seg_beats_r != 0), and while it is set id_differs_r
  // equals (stage_id_r != seg_id_r). Both are registered because the push
  // of the segment queue missed timing when it was decoded from them.
  assign id_switch = seg_open_r && id_differs_r;
  assign seg_room = !rsegq_full && (int'(rbuf_count) < SEG_BUF_BEATS);
  assign stage_take = stage_valid_r && !id_switch && seg_room;

  assign o_rready = port_en_r && (rd_drain_r || (link_active_r && (!stage_valid_r || stage_take)));
  assign r_hs = i_rvalid && o_rready;
  assign stage_load = r_hs && !rd_drain_r && !i_link_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      stage_valid_r <= 1'b0;
    end else if (stage_load) begin
      stage_valid_r <= 1'b1;
    end else if (stage_take) begin
      stage_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_load) begin
      stage_id_r   <= id_t'(i_rid);
      stage_data_r <= i_rdata;
      stage_resp_r <= i_rresp;
      stage_last_r <= i_rlast;
    end
  end

  always_comb begin
    beats_after   = seg_beats_r + 5'(stage_take);
    seg_desc.resp = seg_resp_r;
    if (stage_take) seg_desc.resp[seg_beats_r[3:0]] = stage_resp_r;
    seg_desc.id       = stage_take ? stage_id_r : seg_id_r;
    seg_desc.last     = stage_take && stage_last_r;
    seg_desc.beats_m1 = 4'(beats_after - 5'd1);
    if (stage_take) seg_close = (seg_beats_r == 5'(SEG_BEATS - 1)) || stage_last_r;
    else seg_close = seg_open_r && !rsegq_full && (!stage_valid_r || id_switch);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear || seg_close) begin
      seg_beats_r <= '0;
      seg_open_r  <= 1'b0;
    end else begin
      seg_beats_r <= beats_after;
      if (stage_take) seg_open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_take) seg_id_r <= stage_id_r;
  end

  // ID comparison one cycle early
  always_ff @(posedge i_clk) begin
    if (stage_load) begin
      id_differs_r <= stage_take ? (id_t'(i_rid) != stage_id_r) : (id_t'(i_rid) != seg_id_r);
    end else if (stage_take) begin
      id_differs_r <= 1'b0;
    end
  end

  // Beats past the end of a segment send RESP zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear || seg_close) begin
      seg_resp_r <= '0;
    end else if (stage_take) begin
      seg_resp_r[seg_beats_r[3:0]] <= stage_resp_r;
    end
  end

  hsd_fifo #(
      .DEPTH(RSEGQ_DEPTH),
      .WIDTH($bits(r_seg_t))
  ) u_rseg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_link_clear),
      .i_push (seg_close && !i_link_clear),
      .i_data (seg_desc),
      .o_full (rsegq_full),
      .i_pop  (i_rseg_pop),
      .o_data (o_rseg),
      .o_empty(rsegq_empty),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_rseg_valid = !rsegq_empty;

  hsd_axi_ramq #(
      .DEPTH (SEG_BUF_BEATS),
      .DATA_W(DATA_W),
      .SIDE_W(1)
  ) u_rbeat_buf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_link_clear),
      .i_push     (stage_take),
      .i_push_data(stage_data_r),
      .i_push_side(1'b0),
      .o_count    (rbuf_count),
      .i_pop      (i_rbeat_pop),
      .o_valid    (o_rbeat_valid),
      .o_data     (o_rbeat),
      // Beats of a segment carry no side fields
      /* verilator lint_off PINCONNECTEMPTY */
      .o_side     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Credit returns and events
  // ==========================================================================

  // No queue pops in the cycle of a link clear, so the last return registered
  // before a clear reaches hsd_axi during the clear and is dropped there with
  // the other pending returns.
  logic [2:0] wr_ret_r;
  logic       rd_ret_r;
  logic [1:0] evt_add_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ret_r  <= '0;
      rd_ret_r  <= 1'b0;
      evt_add_r <= '0;
    end else begin
      wr_ret_r  <= 3'(awq_pop) + (wdq_pop ? 3'(SLOTS_PER_BEAT) : 3'd0);
      rd_ret_r  <= arq_pop;
      evt_add_r <= 2'(b_discard) + 2'(r_hs && i_rlast && (rd_drain_r || i_link_clear));
    end
  end

  assign o_wr_ret  = wr_ret_r;
  assign o_rd_ret  = rd_ret_r;
  assign o_evt_add = evt_add_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awid
  ) && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ))
  else $error("hsd_axi_mgr: AW changed before AWREADY");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wlast
  ) && $stable(
      o_wstrb
  ))
  else $error("hsd_axi_mgr: W changed before WREADY");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_arid
  ) && $stable(
      o_araddr
  ))
  else $error("hsd_axi_mgr: AR changed before ARREADY");
  a_wout_valid :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) wvalid_r == (wout_count_r != '0))
  else $error("hsd_axi_mgr: WVALID differs from the output queue");
  a_wlast_match :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    wdq_pop |-> (wdq_side.last == wlast_load))
  else $error("hsd_axi_mgr: WLAST of the link data disagrees with AWLEN");
  a_drain_no_new :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) wr_drain_r |-> !awq_pop)
  else $error("hsd_axi_mgr: AW issued during a drain");
  a_no_pop_in_clear :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_link_clear |-> !awq_pop && !wdq_pop && !arq_pop)
  else $error("hsd_axi_mgr: queue popped in the cycle of a link clear");
  a_seg_open :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) seg_open_r == (seg_beats_r != '0))
  else $error("hsd_axi_mgr: open segment flag differs from the beat count");
  a_id_differs :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    seg_open_r |-> (id_differs_r == (stage_id_r != seg_id_r)))
  else $error("hsd_axi_mgr: registered ID comparison differs from the IDs");
  // The fabric enters reset up to two edges before the unit and keeps no
  // protocol from then on, so an unexpected response is an error only when
  // no unit reset follows it.
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    b_hs && (wr_out_r == '0) && !aw_hs |-> ##[1:2] !i_rst_n)
  else $error("hsd_axi_mgr: B without an outstanding write");
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    r_hs && i_rlast && (rd_out_r == '0) && !ar_hs |-> ##[1:2] !i_rst_n)
  else $error("hsd_axi_mgr: RLAST without an outstanding read");
`endif

endmodule
