// ============================================================================
// hsd_axi.sv : AXI4 subordinate and manager over the link
// ============================================================================

module hsd_axi
  import hsd_pkg::*;
#(
    parameter  int unsigned AXI_ID_W    = 8,
    parameter  int unsigned AXI_ADDR_W  = 64,
    parameter  int unsigned AXI_USER_W  = 0,
    localparam int unsigned AXI_USER_PW = (AXI_USER_W > 0) ? AXI_USER_W : 1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic       [   AXI_ID_W-1:0]                 i_s_axi_awid,
    input  logic       [ AXI_ADDR_W-1:0]                 i_s_axi_awaddr,
    input  logic       [            7:0]                 i_s_axi_awlen,
    input  logic       [            2:0]                 i_s_axi_awsize,
    input  logic       [            1:0]                 i_s_axi_awburst,
    input  logic                                         i_s_axi_awlock,
    input  logic       [            3:0]                 i_s_axi_awcache,
    input  logic       [            2:0]                 i_s_axi_awprot,
    input  logic       [            3:0]                 i_s_axi_awqos,
    input  logic       [            3:0]                 i_s_axi_awregion,
    input  logic       [AXI_USER_PW-1:0]                 i_s_axi_awuser,
    input  logic                                         i_s_axi_awvalid,
    output logic                                         o_s_axi_awready,
    input  logic       [          511:0]                 i_s_axi_wdata,
    input  logic       [           63:0]                 i_s_axi_wstrb,
    input  logic                                         i_s_axi_wlast,
    input  logic                                         i_s_axi_wvalid,
    output logic                                         o_s_axi_wready,
    output logic       [   AXI_ID_W-1:0]                 o_s_axi_bid,
    output logic       [            1:0]                 o_s_axi_bresp,
    output logic                                         o_s_axi_bvalid,
    input  logic                                         i_s_axi_bready,
    input  logic       [   AXI_ID_W-1:0]                 i_s_axi_arid,
    input  logic       [ AXI_ADDR_W-1:0]                 i_s_axi_araddr,
    input  logic       [            7:0]                 i_s_axi_arlen,
    input  logic       [            2:0]                 i_s_axi_arsize,
    input  logic       [            1:0]                 i_s_axi_arburst,
    input  logic                                         i_s_axi_arlock,
    input  logic       [            3:0]                 i_s_axi_arcache,
    input  logic       [            2:0]                 i_s_axi_arprot,
    input  logic       [            3:0]                 i_s_axi_arqos,
    input  logic       [            3:0]                 i_s_axi_arregion,
    input  logic       [AXI_USER_PW-1:0]                 i_s_axi_aruser,
    input  logic                                         i_s_axi_arvalid,
    output logic                                         o_s_axi_arready,
    output logic       [   AXI_ID_W-1:0]                 o_s_axi_rid,
    output logic       [          511:0]                 o_s_axi_rdata,
    output logic       [            1:0]                 o_s_axi_rresp,
    output logic                                         o_s_axi_rlast,
    output logic                                         o_s_axi_rvalid,
    input  logic                                         i_s_axi_rready,
    output logic       [   AXI_ID_W-1:0]                 o_m_axi_awid,
    output logic       [ AXI_ADDR_W-1:0]                 o_m_axi_awaddr,
    output logic       [            7:0]                 o_m_axi_awlen,
    output logic       [            2:0]                 o_m_axi_awsize,
    output logic       [            1:0]                 o_m_axi_awburst,
    output logic                                         o_m_axi_awlock,
    output logic       [            3:0]                 o_m_axi_awcache,
    output logic       [            2:0]                 o_m_axi_awprot,
    output logic       [            3:0]                 o_m_axi_awqos,
    output logic       [            3:0]                 o_m_axi_awregion,
    output logic       [AXI_USER_PW-1:0]                 o_m_axi_awuser,
    output logic                                         o_m_axi_awvalid,
    input  logic                                         i_m_axi_awready,
    output logic       [          511:0]                 o_m_axi_wdata,
    output logic       [           63:0]                 o_m_axi_wstrb,
    output logic                                         o_m_axi_wlast,
    output logic                                         o_m_axi_wvalid,
    input  logic                                         i_m_axi_wready,
    input  logic       [   AXI_ID_W-1:0]                 i_m_axi_bid,
    input  logic       [            1:0]                 i_m_axi_bresp,
    input  logic                                         i_m_axi_bvalid,
    output logic                                         o_m_axi_bready,
    output logic       [   AXI_ID_W-1:0]                 o_m_axi_arid,
    output logic       [ AXI_ADDR_W-1:0]                 o_m_axi_araddr,
    output logic       [            7:0]                 o_m_axi_arlen,
    output logic       [            2:0]                 o_m_axi_arsize,
    output logic       [            1:0]                 o_m_axi_arburst,
    output logic                                         o_m_axi_arlock,
    output logic       [            3:0]                 o_m_axi_arcache,
    output logic       [            2:0]                 o_m_axi_arprot,
    output logic       [            3:0]                 o_m_axi_arqos,
    output logic       [            3:0]                 o_m_axi_arregion,
    output logic       [AXI_USER_PW-1:0]                 o_m_axi_aruser,
    output logic                                         o_m_axi_arvalid,
    input  logic                                         i_m_axi_arready,
    input  logic       [   AXI_ID_W-1:0]                 i_m_axi_rid,
    input  logic       [          511:0]                 i_m_axi_rdata,
    input  logic       [            1:0]                 i_m_axi_rresp,
    input  logic                                         i_m_axi_rlast,
    input  logic                                         i_m_axi_rvalid,
    output logic                                         o_m_axi_rready,
    input  logic                                         i_link_up,
    input  logic                                         i_link_active,
    input  logic                                         i_link_clear,
    output logic                                         o_egr_valid,
    output logic                                         o_egr_more,
    output logic       [            2:0]                 o_egr_count,
    output chunk_t                                       o_egr_slots,
    input  logic                                         i_egr_take,
    input  logic                                         i_egr_short,
    input  logic                                         i_ing_valid,
    input  chunk_tag_e                                   i_ing_tag,
    input  logic                                         i_ing_short,
    input  chunk_t                                       i_ing_chunk,
    output logic       [            1:0]                 o_cred_req_valid,
    output logic       [            1:0][CRED_REQ_W-1:0] o_cred_req_slots,
    input  logic       [            1:0]                 i_cred_gnt,
    output logic       [            1:0][CRED_RET_W-1:0] o_cred_ret,
    output logic                                         o_evt_discard
);

  import hsd_axi_pkg::*;

  localparam int unsigned EGRESS_DEPTH = 32;
  localparam int unsigned EVT_W = 9;

  // ==========================================================================
  // Parser
  // ==========================================================================

  logic     [                2:0] p_aw_count;
  axi_req_t [SLOTS_PER_CHUNK-1:0] p_aw_req;
  logic     [                2:0] p_ar_count;
  axi_req_t [SLOTS_PER_CHUNK-1:0] p_ar_req;
  logic     [                2:0] p_b_count;
  axi_b_t   [SLOTS_PER_CHUNK-1:0] p_b;
  logic                           p_w_valid;
  data_t                          p_w_data;
  w_side_t                        p_w_side;
  logic                           p_r_valid;
  data_t                          p_r_data;
  r_side_t                        p_r_side;
  logic     [                2:0] p_wr_ret;

  hsd_axi_parse u_parse (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_link_clear),
      .i_ing_valid(i_ing_valid),
      .i_ing_tag  (i_ing_tag),
      .i_ing_short(i_ing_short),
      .i_ing_chunk(i_ing_chunk),
      .o_aw_count (p_aw_count),
      .o_aw_req   (p_aw_req),
      .o_ar_count (p_ar_count),
      .o_ar_req   (p_ar_req),
      .o_b_count  (p_b_count),
      .o_b        (p_b),
      .o_w_valid  (p_w_valid),
      .o_w_data   (p_w_data),
      .o_w_side   (p_w_side),
      .o_r_valid  (p_r_valid),
      .o_r_data   (p_r_data),
      .o_r_side   (p_r_side),
      .o_wr_ret   (p_wr_ret)
  );

  // ==========================================================================
  // Subordinate
  // ==========================================================================

  logic           aw_valid;
  axi_req_t       aw_req;
  logic           aw_pop;
  logic           ar_valid;
  axi_req_t       ar_req;
  logic           ar_pop;
  logic           wseg_valid;
  w_seg_t         wseg;
  logic           wseg_pop;
  slot_t          wstrb_slot;
  logic           wstrb_pop;
  logic           wbeat_valid;
  data_t          wbeat;
  logic           wbeat_pop;
  logic     [6:0] sub_wr_evt;
  logic           sub_rd_evt;

  hsd_axi_sub_wr #(
      .AXI_ID_W  (AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_USER_W(AXI_USER_W)
  ) u_sub_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_up    (i_link_up),
      .i_link_active(i_link_active),
      .i_link_clear (i_link_clear),
      .i_awid       (i_s_axi_awid),
      .i_awaddr     (i_s_axi_awaddr),
      .i_awlen      (i_s_axi_awlen),
      .i_awsize     (i_s_axi_awsize),
      .i_awburst    (i_s_axi_awburst),
      .i_awlock     (i_s_axi_awlock),
      .i_awcache    (i_s_axi_awcache),
      .i_awprot     (i_s_axi_awprot),
      .i_awqos      (i_s_axi_awqos),
      .i_awregion   (i_s_axi_awregion),
      .i_awuser     (i_s_axi_awuser),
      .i_awvalid    (i_s_axi_awvalid),
      .o_awready    (o_s_axi_awready),
      .i_wdata      (i_s_axi_wdata),
      .i_wstrb      (i_s_axi_wstrb),
      .i_wlast      (i_s_axi_wlast),
      .i_wvalid     (i_s_axi_wvalid),
      .o_wready     (o_s_axi_wready),
      .o_bid        (o_s_axi_bid),
      .o_bresp      (o_s_axi_bresp),
      .o_bvalid     (o_s_axi_bvalid),
      .i_bready     (i_s_axi_bready),
      .o_aw_valid   (aw_valid),
      .o_aw_req     (aw_req),
      .i_aw_pop     (aw_pop),
      .o_wseg_valid (wseg_valid),
      .o_wseg       (wseg),
      .i_wseg_pop   (wseg_pop),
      .o_wstrb_slot (wstrb_slot),
      .i_wstrb_pop  (wstrb_pop),
      .o_wbeat_valid(wbeat_valid),
      .o_wbeat      (wbeat),
      .i_wbeat_pop  (wbeat_pop),
      .i_b_count    (p_b_count),
      .i_b          (p_b),
      .o_evt_add    (sub_wr_evt)
  );

  hsd_axi_sub_rd #(
      .AXI_ID_W  (AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_USER_W(AXI_USER_W)
  ) u_sub_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_up    (i_link_up),
      .i_link_active(i_link_active),
      .i_link_clear (i_link_clear),
      .i_arid       (i_s_axi_arid),
      .i_araddr     (i_s_axi_araddr),
      .i_arlen      (i_s_axi_arlen),
      .i_arsize     (i_s_axi_arsize),
      .i_arburst    (i_s_axi_arburst),
      .i_arlock     (i_s_axi_arlock),
      .i_arcache    (i_s_axi_arcache),
      .i_arprot     (i_s_axi_arprot),
      .i_arqos      (i_s_axi_arqos),
      .i_arregion   (i_s_axi_arregion),
      .i_aruser     (i_s_axi_aruser),
      .i_arvalid    (i_s_axi_arvalid),
      .o_arready    (o_s_axi_arready),
      .o_rid        (o_s_axi_rid),
      .o_rdata      (o_s_axi_rdata),
      .o_rresp      (o_s_axi_rresp),
      .o_rlast      (o_s_axi_rlast),
      .o_rvalid     (o_s_axi_rvalid),
      .i_rready     (i_s_axi_rready),
      .o_ar_valid   (ar_valid),
      .o_ar_req     (ar_req),
      .i_ar_pop     (ar_pop),
      .i_r_valid    (p_r_valid),
      .i_r_data     (p_r_data),
      .i_r_side     (p_r_side),
      .o_evt        (sub_rd_evt)
  );

  // ==========================================================================
  // Manager
  // ==========================================================================

  logic         rseg_valid;
  r_seg_t       rseg;
  logic         rseg_pop;
  logic         rbeat_valid;
  data_t        rbeat;
  logic         rbeat_pop;
  logic         b_valid;
  axi_b_t       b_rsp;
  logic         b_pop;
  logic   [2:0] mgr_wr_ret;
  logic         mgr_rd_ret;
  logic   [1:0] mgr_evt;

  hsd_axi_mgr #(
      .AXI_ID_W  (AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_USER_W(AXI_USER_W)
  ) u_mgr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_active(i_link_active),
      .i_link_clear (i_link_clear),
      .o_awid       (o_m_axi_awid),
      .o_awaddr     (o_m_axi_awaddr),
      .o_awlen      (o_m_axi_awlen),
      .o_awsize     (o_m_axi_awsize),
      .o_awburst    (o_m_axi_awburst),
      .o_awlock     (o_m_axi_awlock),
      .o_awcache    (o_m_axi_awcache),
      .o_awprot     (o_m_axi_awprot),
      .o_awqos      (o_m_axi_awqos),
      .o_awregion   (o_m_axi_awregion),
      .o_awuser     (o_m_axi_awuser),
      .o_awvalid    (o_m_axi_awvalid),
      .i_awready    (i_m_axi_awready),
      .o_wdata      (o_m_axi_wdata),
      .o_wstrb      (o_m_axi_wstrb),
      .o_wlast      (o_m_axi_wlast),
      .o_wvalid     (o_m_axi_wvalid),
      .i_wready     (i_m_axi_wready),
      .i_bid        (i_m_axi_bid),
      .i_bresp      (i_m_axi_bresp),
      .i_bvalid     (i_m_axi_bvalid),
      .o_bready     (o_m_axi_bready),
      .o_arid       (o_m_axi_arid),
      .o_araddr     (o_m_axi_araddr),
      .o_arlen      (o_m_axi_arlen),
      .o_arsize     (o_m_axi_arsize),
      .o_arburst    (o_m_axi_arburst),
      .o_arlock     (o_m_axi_arlock),
      .o_arcache    (o_m_axi_arcache),
      .o_arprot     (o_m_axi_arprot),
      .o_arqos      (o_m_axi_arqos),
      .o_arregion   (o_m_axi_arregion),
      .o_aruser     (o_m_axi_aruser),
      .o_arvalid    (o_m_axi_arvalid),
      .i_arready    (i_m_axi_arready),
      .i_rid        (i_m_axi_rid),
      .i_rdata      (i_m_axi_rdata),
      .i_rresp      (i_m_axi_rresp),
      .i_rlast      (i_m_axi_rlast),
      .i_rvalid     (i_m_axi_rvalid),
      .o_rready     (o_m_axi_rready),
      .i_aw_count   (p_aw_count),
      .i_aw_req     (p_aw_req),
      .i_ar_count   (p_ar_count),
      .i_ar_req     (p_ar_req),
      .i_w_valid    (p_w_valid),
      .i_w_data     (p_w_data),
      .i_w_side     (p_w_side),
      .o_rseg_valid (rseg_valid),
      .o_rseg       (rseg),
      .i_rseg_pop   (rseg_pop),
      .o_rbeat_valid(rbeat_valid),
      .o_rbeat      (rbeat),
      .i_rbeat_pop  (rbeat_pop),
      .o_b_valid    (b_valid),
      .o_b          (b_rsp),
      .i_b_pop      (b_pop),
      .o_wr_ret     (mgr_wr_ret),
      .o_rd_ret     (mgr_rd_ret),
      .o_evt_add    (mgr_evt)
  );

  // ==========================================================================
  // Egress
  // ==========================================================================

  hsd_axi_egress #(
      .QUEUE_DEPTH(EGRESS_DEPTH)
  ) u_egress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_clear    (i_link_clear),
      .i_aw_valid      (aw_valid),
      .i_aw_req        (aw_req),
      .o_aw_pop        (aw_pop),
      .i_ar_valid      (ar_valid),
      .i_ar_req        (ar_req),
      .o_ar_pop        (ar_pop),
      .i_wseg_valid    (wseg_valid),
      .i_wseg          (wseg),
      .o_wseg_pop      (wseg_pop),
      .i_wstrb_slot    (wstrb_slot),
      .o_wstrb_pop     (wstrb_pop),
      .i_wbeat_valid   (wbeat_valid),
      .i_wbeat         (wbeat),
      .o_wbeat_pop     (wbeat_pop),
      .i_rseg_valid    (rseg_valid),
      .i_rseg          (rseg),
      .o_rseg_pop      (rseg_pop),
      .i_rbeat_valid   (rbeat_valid),
      .i_rbeat         (rbeat),
      .o_rbeat_pop     (rbeat_pop),
      .i_b_valid       (b_valid),
      .i_b             (b_rsp),
      .o_b_pop         (b_pop),
      .o_cred_req_valid(o_cred_req_valid),
      .o_cred_req_slots(o_cred_req_slots),
      .i_cred_gnt      (i_cred_gnt),
      .o_egr_valid     (o_egr_valid),
      .o_egr_more      (o_egr_more),
      .o_egr_count     (o_egr_count),
      .o_egr_slots     (o_egr_slots),
      .i_egr_take      (i_egr_take),
      .i_egr_short     (i_egr_short)
  );

  // ==========================================================================
  // Credit returns
  // ==========================================================================

  logic [1:0][CRED_RET_W-1:0] cred_ret_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      cred_ret_r <= '0;
    end else begin
      cred_ret_r[CLS_AXI_WR] <= CRED_RET_W'(p_wr_ret) + CRED_RET_W'(mgr_wr_ret);
      cred_ret_r[CLS_AXI_RD] <= CRED_RET_W'(mgr_rd_ret);
    end
  end

  assign o_cred_ret = cred_ret_r;

  // ==========================================================================
  // Discard events
  // ==========================================================================

  // Several transactions can be cut in one cycle, so the events are counted
  // and pulsed out one per cycle
  logic [EVT_W-1:0] evt_count_r;
  logic             evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_count_r <= '0;
      evt_r       <= 1'b0;
    end else begin
      evt_count_r <= evt_count_r + EVT_W'(sub_wr_evt) + EVT_W'(sub_rd_evt) + EVT_W'(mgr_evt)
                     - EVT_W'(evt_count_r != '0);
      evt_r <= (evt_count_r != '0);
    end
  end

  assign o_evt_discard = evt_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The subordinate keeps counters per ID, 2^AXI_ID_W of each
  if (AXI_ID_W < 1 || AXI_ID_W > TRACK_ID_MAX_W) begin : g_bad_id_w
    $error("hsd_axi: AXI_ID_W must be 1 to 8");
  end

  if (AXI_ADDR_W < 12 || AXI_ADDR_W > ADDR_MAX_W) begin : g_bad_addr_w
    $error("hsd_axi: AXI_ADDR_W must be 12 to 64");
  end

  if (AXI_USER_W > USER_MAX_W) begin : g_bad_user_w
    $error("hsd_axi: AXI_USER_W must be 0 to 8");
  end

`ifndef SYNTHESIS
  a_ret_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (int'(p_wr_ret) + int'(mgr_wr_ret)) < (1 << CRED_RET_W))
  else $error("hsd_axi: credit return overflow");
  a_evt_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) evt_count_r < EVT_W'((1 << EVT_W) - 8))
  else $error("hsd_axi: discard event count overflow");
`endif

endmodule
