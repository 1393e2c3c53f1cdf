// ============================================================================
// hsd_lane_map.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_lane_map
  import hsd_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic                      i_load,
  input  phy_mask_t                 i_tx_good,
  input  phy_mask_t                 i_rx_good,
  output logic                      o_tx_ok,
  output logic                      o_tx_half,
  output logic                      o_rx_ok,
  output logic                      o_rx_half,
  output lane_map_t                 o_tx_map,
  output lane_map_t                 o_rx_map,
  input  tx_pattern_e               i_tx_pattern,
  input  data_words_t               i_tx_logical,
  input  phy_words_t                i_tx_pattern_word,
  output phy_words_t                o_phy_tx_word,
  input  phy_words_t                i_rx_word,
  input  phy_mask_t                 i_rx_marker,
  output data_words_t               o_rx_logical,
  output logic [NUM_DATA_LANES-1:0] o_rx_marker
);

endmodule
