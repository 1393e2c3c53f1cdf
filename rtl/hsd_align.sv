// ============================================================================
// hsd_align.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_align
  import hsd_pkg::*;
(
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  phy_words_t i_rx_word,
  input  phy_mask_t  i_rx_valid,
  input  logic       i_search,
  input  phy_mask_t  i_lane_enable,
  output phy_mask_t  o_lane_locked,
  output phy_mask_t  o_lane_deskewed,
  output logic       o_done,
  output phy_words_t o_word,
  output phy_mask_t  o_marker
);

endmodule
