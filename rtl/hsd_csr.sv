// ============================================================================
// hsd_csr.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_csr
  import hsd_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_apb_psel,
  input  logic                  i_apb_penable,
  input  logic                  i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0] i_apb_paddr,
  input  logic [APB_DATA_W-1:0] i_apb_pwdata,
  input  logic [3:0]            i_apb_pstrb,
  input  logic [2:0]            i_apb_pprot,
  output logic [APB_DATA_W-1:0] o_apb_prdata,
  output logic                  o_apb_pready,
  output logic                  o_apb_pslverr,
  output logic                  o_irq,
  output csr_cfg_t              o_cfg,
  input  csr_evt_t              i_evt,
  input  ltsm_state_e           i_state,
  input  logic                  i_link_up,
  input  logic                  i_tx_half,
  input  logic                  i_rx_half,
  input  lane_map_t             i_tx_map,
  input  lane_map_t             i_rx_map,
  input  phy_mask_t             i_clk_good,
  input  phy_mask_t             i_lane_pass,
  input  phy_mask_t             i_lane_locked,
  input  phy_mask_t             i_lane_deskewed,
  input  phy_codes_t            i_data_code,
  input  phy_codes_t            i_mon_code,
  input  phy_codes_t            i_eye_lo,
  input  phy_codes_t            i_eye_hi,
  input  pool_vec_t             i_cred_avail,
  output logic                  o_rreq_valid,
  output sb_payload_t           o_rreq_payload,
  input  logic                  i_rreq_ready,
  input  logic                  i_rrsp_valid,
  input  sb_payload_t           i_rrsp_payload,
  input  logic                  i_rreq_fail,
  input  logic                  i_rind_valid,
  input  sb_payload_t           i_rind_payload,
  output logic                  o_rind_rsp_valid,
  output sb_payload_t           o_rind_rsp_payload
);

endmodule
