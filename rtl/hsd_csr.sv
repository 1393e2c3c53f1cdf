// ============================================================================
// hsd_csr.sv : APB4 register file and remote register window
// ============================================================================

module hsd_csr
  import hsd_pkg::*;
  import hsd_csr_pkg::*;
#(
    parameter  int unsigned NUM_MODULES   = 1,
    localparam int unsigned UNACK_COUNT_W = $clog2(NUM_MODULES * REPLAY_FLITS + 1)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_apb_psel,
    input  logic                               i_apb_penable,
    input  logic                               i_apb_pwrite,
    input  logic           [   APB_ADDR_W-1:0] i_apb_paddr,
    input  logic           [   APB_DATA_W-1:0] i_apb_pwdata,
    input  logic           [              3:0] i_apb_pstrb,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [              2:0] i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [   APB_DATA_W-1:0] o_apb_prdata,
    output logic                               o_apb_pready,
    output logic                               o_apb_pslverr,
    output logic                               o_irq,
    output csr_cfg_t                           o_cfg,
    input  csr_evt_t                           i_evt,
    input  ltsm_state_e                        i_state,
    input  retrain_cause_e                     i_retrain_cause,
    input  logic                               i_link_up,
    input  logic                               i_tx_half,
    input  logic                               i_rx_half,
    input  lane_map_t      [  NUM_MODULES-1:0] i_tx_map,
    input  lane_map_t      [  NUM_MODULES-1:0] i_rx_map,
    input  logic           [  NUM_MODULES-1:0] i_tx_modules,
    input  logic           [  NUM_MODULES-1:0] i_rx_modules,
    input  phy_mask_t      [  NUM_MODULES-1:0] i_clk_good,
    input  phy_mask_t      [  NUM_MODULES-1:0] i_lane_pass,
    input  phy_mask_t      [  NUM_MODULES-1:0] i_lane_locked,
    input  phy_mask_t      [  NUM_MODULES-1:0] i_lane_deskewed,
    input  phy_codes_t     [  NUM_MODULES-1:0] i_data_code,
    input  phy_codes_t     [  NUM_MODULES-1:0] i_mon_code,
    input  phy_codes_t     [  NUM_MODULES-1:0] i_eye_lo,
    input  phy_codes_t     [  NUM_MODULES-1:0] i_eye_hi,
    input  pool_vec_t                          i_cred_avail,
    output logic                               o_rreq_valid,
    output sb_payload_t                        o_rreq_payload,
    input  logic                               i_rreq_ready,
    input  logic                               i_rrsp_valid,
    input  sb_payload_t                        i_rrsp_payload,
    input  logic                               i_rreq_fail,
    input  logic                               i_rind_valid,
    input  sb_payload_t                        i_rind_payload,
    output logic                               o_rind_rsp_valid,
    output sb_payload_t                        o_rind_rsp_payload,
    input  logic                               i_sel_mode,
    input  logic                               i_unacked_valid,
    input  logic           [UNACK_COUNT_W-1:0] i_unacked_count,
    input  phy_mask_t      [  NUM_MODULES-1:0] i_move_done,
    input  phy_mask_t      [  NUM_MODULES-1:0] i_move_fail,
    input  pm_tx_state_e                       i_pm_tx_state,
    input  pm_rx_state_e                       i_pm_rx_state,
    input  pm_exit_cause_e                     i_pm_exit_cause,
    input  logic                               i_pm_partner_support,
    input  pm_exit_t                           i_pm_partner_blocks,
    input  logic                               i_pm_hold,
    input  logic                               i_pm_partner_hold,
    input  logic                               i_pm_hold_urgent,
    input  fec_cnt_t       [  NUM_MODULES-1:0] i_fec_cnt,
    input  logic                               i_tx_fec,
    input  logic                               i_rx_fec,
    input  logic                               i_partner_fec_request,
    input  lane_idx_t      [  NUM_MODULES-1:0] i_tx_parity_lane,
    input  lane_idx_t      [  NUM_MODULES-1:0] i_rx_parity_lane,
    input  module_skew_t                       i_module_skew,
    input  logic                               i_module_skew_valid,
    input  logic                               i_module_skew_apart
);

  csr_req_t        req;
  logic            pready;
  data_t           ctrl_rdata;
  data_t           count_rdata;
  data_t           status_rdata;
  csr_evt_t        evt_sampled;
  logic     [15:0] sb_timeout;

  // ==========================================================================
  // Request and decode
  // ==========================================================================

  hsd_csr_access u_access (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_apb_psel    (i_apb_psel),
      .i_apb_pwrite  (i_apb_pwrite),
      .i_apb_paddr   (i_apb_paddr),
      .i_apb_pwdata  (i_apb_pwdata),
      .i_apb_pstrb   (i_apb_pstrb),
      .i_pready      (pready),
      .i_rind_valid  (i_rind_valid),
      .i_rind_payload(i_rind_payload),
      .o_req         (req)
  );

  // ==========================================================================
  // Register file
  // ==========================================================================

  hsd_csr_ctrl u_ctrl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (req),
      .i_evt       (evt_sampled),
      .o_cfg       (o_cfg),
      .o_irq       (o_irq),
      .o_sb_timeout(sb_timeout),
      .o_rdata     (ctrl_rdata)
  );

  hsd_csr_counters #(
      .NUM_MODULES(NUM_MODULES)
  ) u_counters (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_evt          (i_evt),
      .i_unacked_valid(i_unacked_valid),
      .i_unacked_count(i_unacked_count),
      .i_move_done    (i_move_done),
      .i_move_fail    (i_move_fail),
      .i_fec_cnt      (i_fec_cnt),
      .i_req          (req),
      .o_evt          (evt_sampled),
      .o_rdata        (count_rdata)
  );

  hsd_csr_status #(
      .NUM_MODULES(NUM_MODULES)
  ) u_status (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_req                (req),
      .i_state              (i_state),
      .i_retrain_cause      (i_retrain_cause),
      .i_link_up            (i_link_up),
      .i_tx_half            (i_tx_half),
      .i_rx_half            (i_rx_half),
      .i_tx_map             (i_tx_map),
      .i_rx_map             (i_rx_map),
      .i_tx_modules         (i_tx_modules),
      .i_rx_modules         (i_rx_modules),
      .i_clk_good           (i_clk_good),
      .i_lane_pass          (i_lane_pass),
      .i_lane_locked        (i_lane_locked),
      .i_lane_deskewed      (i_lane_deskewed),
      .i_data_code          (i_data_code),
      .i_mon_code           (i_mon_code),
      .i_eye_lo             (i_eye_lo),
      .i_eye_hi             (i_eye_hi),
      .i_cred_avail         (i_cred_avail),
      .i_sel_mode           (i_sel_mode),
      .i_pm_tx_state        (i_pm_tx_state),
      .i_pm_rx_state        (i_pm_rx_state),
      .i_pm_exit_cause      (i_pm_exit_cause),
      .i_pm_partner_support (i_pm_partner_support),
      .i_pm_partner_blocks  (i_pm_partner_blocks),
      .i_pm_hold            (i_pm_hold),
      .i_pm_partner_hold    (i_pm_partner_hold),
      .i_pm_hold_urgent     (i_pm_hold_urgent),
      .i_link_down          (i_evt.link_down),
      .i_tx_fec             (i_tx_fec),
      .i_rx_fec             (i_rx_fec),
      .i_partner_fec_request(i_partner_fec_request),
      .i_tx_parity_lane     (i_tx_parity_lane),
      .i_rx_parity_lane     (i_rx_parity_lane),
      .i_module_skew        (i_module_skew),
      .i_module_skew_valid  (i_module_skew_valid),
      .i_module_skew_apart  (i_module_skew_apart),
      .o_rdata              (status_rdata)
  );

  // ==========================================================================
  // Completion and remote window
  // ==========================================================================

  // Every kind of register is read by exactly one of the three units, and
  // the other two give zero for it.
  hsd_csr_remote u_remote (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req             (req),
      .i_rdata           (ctrl_rdata | count_rdata | status_rdata),
      .i_sb_timeout      (sb_timeout),
      .o_pready          (pready),
      .o_apb_prdata      (o_apb_prdata),
      .o_apb_pready      (o_apb_pready),
      .o_apb_pslverr     (o_apb_pslverr),
      .o_rreq_valid      (o_rreq_valid),
      .o_rreq_payload    (o_rreq_payload),
      .i_rreq_ready      (i_rreq_ready),
      .i_rrsp_valid      (i_rrsp_valid),
      .i_rrsp_payload    (i_rrsp_payload),
      .i_rreq_fail       (i_rreq_fail),
      .o_rind_rsp_valid  (o_rind_rsp_valid),
      .o_rind_rsp_payload(o_rind_rsp_payload)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Judged two edges late, so that a master which ends its access with the
  // reset input is excused by the reset, which reaches this unit two edges
  // after the input
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (i_apb_psel && i_apb_penable && !o_apb_pready) ##3 1'b1 |->
      $past(
      i_apb_psel, 2
  ) && ($past(
      i_apb_paddr, 2
  ) == $past(
      i_apb_paddr, 3
  )) && ($past(
      i_apb_pwrite, 2
  ) == $past(
      i_apb_pwrite, 3
  )))
  else $error("hsd_csr: APB request changed before PREADY");
  a_rsp_bound :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_rind_valid |-> ##[2:3] o_rind_rsp_valid)
  else $error("hsd_csr: partner request not answered within three cycles");
`endif

endmodule
