// ============================================================================
// hsd_dll_ctl.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_dll_ctl
  import hsd_pkg::*;
(
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  phy_words_t i_rx_word,
  input  phy_mask_t  i_rx_valid,
  input  phy_words_t i_mon_word,
  output phy_codes_t o_data_code,
  output phy_codes_t o_mon_code,
  input  code_t      i_min_width,
  input  phy_mask_t  i_lane_enable,
  input  logic       i_sweep_start,
  output logic       o_sweep_done,
  output phy_mask_t  o_lane_pass,
  input  logic       i_track_en,
  output logic       o_retrain_req,
  output phy_codes_t o_eye_lo,
  output phy_codes_t o_eye_hi
);

endmodule
