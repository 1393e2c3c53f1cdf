// ============================================================================
// hsd_csr_low_new.sv : register file, addresses below 0x0260
// ============================================================================

module hsd_csr_low
  import hsd_pkg::*;
  import hsd_csr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_apb_psel,
    input  logic                            i_apb_penable,
    input  logic                            i_apb_pwrite,
    input  logic           [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic           [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic           [           3:0] i_apb_pstrb,
    input  logic           [           2:0] i_apb_pprot,
    output logic           [APB_DATA_W-1:0] o_apb_prdata,
    output logic                            o_apb_pready,
    output logic                            o_apb_pslverr,
    output logic                            o_irq,
    output csr_cfg_t                        o_cfg,
    input  csr_evt_t                        i_evt,
    input  ltsm_state_e                     i_state,
    input  retrain_cause_e                  i_retrain_cause,
    input  logic                            i_link_up,
    input  logic                            i_tx_half,
    input  logic                            i_rx_half,
    input  lane_map_t                       i_tx_map,
    input  lane_map_t                       i_rx_map,
    input  logic                            i_tx_modules,
    input  logic                            i_rx_modules,
    input  phy_mask_t                       i_clk_good,
    input  phy_mask_t                       i_lane_pass,
    input  phy_mask_t                       i_lane_locked,
    input  phy_mask_t                       i_lane_deskewed,
    input  phy_codes_t                      i_data_code,
    input  phy_codes_t                      i_mon_code,
    input  phy_codes_t                      i_eye_lo,
    input  phy_codes_t                      i_eye_hi,
    input  pool_vec_t                       i_cred_avail,
    output logic                            o_rreq_valid,
    output sb_payload_t                     o_rreq_payload,
    input  logic                            i_rreq_ready,
    input  logic                            i_rrsp_valid,
    input  sb_payload_t                     i_rrsp_payload,
    input  logic                            i_rreq_fail,
    input  logic                            i_rind_valid,
    input  sb_payload_t                     i_rind_payload,
    output logic                            o_rind_rsp_valid,
    output sb_payload_t                     o_rind_rsp_payload,
    input  logic                            i_sel_mode,
    input  logic                            i_unacked_valid,
    input  logic           [   UNACK_W-1:0] i_unacked_count,
    input  phy_mask_t                       i_move_done,
    input  phy_mask_t                       i_move_fail,
    input  pm_tx_state_e                    i_pm_tx_state,
    input  pm_rx_state_e                    i_pm_rx_state,
    input  pm_exit_cause_e                  i_pm_exit_cause,
    input  logic                            i_pm_partner_support,
    input  pm_exit_t                        i_pm_partner_blocks,
    input  logic                            i_pm_hold,
    input  logic                            i_pm_partner_hold,
    input  fec_cnt_t                        i_fec_cnt,
    input  logic                            i_tx_fec,
    input  logic                            i_rx_fec,
    input  logic                            i_partner_fec_request,
    input  lane_idx_t                       i_tx_parity_lane,
    input  lane_idx_t                       i_rx_parity_lane,
    input  logic           [          11:0] i_module_skew,
    input  logic                            i_module_skew_valid,
    input  logic                            i_module_skew_apart
);

  // Local words from 0x0260 on are sent to 0x00FC, which is unmapped in both
  // versions. Window addresses pass unchanged.
  function automatic logic [15:0] held(input logic [15:0] addr);
    if (!addr[15] && addr[14:0] >= 15'h0260) return {14'h003F, addr[1:0]};
    return addr;
  endfunction

  logic        [15:0] paddr;
  sb_rreq_t           rind;
  sb_payload_t        rind_payload;

  always_comb begin
    paddr                              = held(i_apb_paddr);
    rind                               = sb_rreq_t'(i_rind_payload);
    rind.addr                          = held(rind.addr);
    rind_payload                       = i_rind_payload;
    rind_payload[$bits(sb_rreq_t)-1:0] = rind;
  end

  // PM_STATUS.HOLD_URGENT is new in this version, so its input is held at 0
  hsd_csr u_csr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .i_apb_pprot(i_apb_pprot),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pready(o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq(o_irq),
      .o_cfg(o_cfg),
      .i_evt(i_evt),
      .i_state(i_state),
      .i_retrain_cause(i_retrain_cause),
      .i_link_up(i_link_up),
      .i_tx_half(i_tx_half),
      .i_rx_half(i_rx_half),
      .i_tx_map(i_tx_map),
      .i_rx_map(i_rx_map),
      .i_tx_modules(i_tx_modules),
      .i_rx_modules(i_rx_modules),
      .i_clk_good(i_clk_good),
      .i_lane_pass(i_lane_pass),
      .i_lane_locked(i_lane_locked),
      .i_lane_deskewed(i_lane_deskewed),
      .i_data_code(i_data_code),
      .i_mon_code(i_mon_code),
      .i_eye_lo(i_eye_lo),
      .i_eye_hi(i_eye_hi),
      .i_cred_avail(i_cred_avail),
      .o_rreq_valid(o_rreq_valid),
      .o_rreq_payload(o_rreq_payload),
      .i_rreq_ready(i_rreq_ready),
      .i_rrsp_valid(i_rrsp_valid),
      .i_rrsp_payload(i_rrsp_payload),
      .i_rreq_fail(i_rreq_fail),
      .i_rind_valid(i_rind_valid),
      .i_rind_payload(rind_payload),
      .o_rind_rsp_valid(o_rind_rsp_valid),
      .o_rind_rsp_payload(o_rind_rsp_payload),
      .i_sel_mode(i_sel_mode),
      .i_unacked_valid(i_unacked_valid),
      .i_unacked_count(i_unacked_count),
      .i_move_done(i_move_done),
      .i_move_fail(i_move_fail),
      .i_pm_tx_state(i_pm_tx_state),
      .i_pm_rx_state(i_pm_rx_state),
      .i_pm_exit_cause(i_pm_exit_cause),
      .i_pm_partner_support(i_pm_partner_support),
      .i_pm_partner_blocks(i_pm_partner_blocks),
      .i_pm_hold(i_pm_hold),
      .i_pm_partner_hold(i_pm_partner_hold),
      .i_pm_hold_urgent(1'b0),
      .i_fec_cnt(i_fec_cnt),
      .i_tx_fec(i_tx_fec),
      .i_rx_fec(i_rx_fec),
      .i_partner_fec_request(i_partner_fec_request),
      .i_tx_parity_lane(i_tx_parity_lane),
      .i_rx_parity_lane(i_rx_parity_lane),
      .i_module_skew(i_module_skew),
      .i_module_skew_valid(i_module_skew_valid),
      .i_module_skew_apart(i_module_skew_apart)
  );

endmodule
