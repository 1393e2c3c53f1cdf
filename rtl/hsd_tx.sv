// ============================================================================
// hsd_tx.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_tx
  import hsd_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [2:0][3:0]               i_wrr_weight,
  input  tx_pattern_e                   i_pattern,
  input  logic                          i_half,
  input  logic                          i_link_clear,
  input  logic [NUM_PROTOCOLS-1:0]      i_egr_valid,
  input  logic [NUM_PROTOCOLS-1:0]      i_egr_more,
  input  logic [NUM_PROTOCOLS-1:0][2:0] i_egr_count,
  input  chunk_t [NUM_PROTOCOLS-1:0]    i_egr_slots,
  output logic [NUM_PROTOCOLS-1:0]      o_egr_take,
  output logic                          o_egr_short,
  input  replay_mode_e                  i_rp_mode,
  input  seq_t                          i_rp_seq,
  input  beat_t                         i_rp_beat,
  input  flit_tags_t                    i_rp_tags,
  output logic                          o_beat_pre,
  output beat_idx_t                     o_beat_pre_idx,
  output logic                          o_new_beat_valid,
  output beat_idx_t                     o_new_beat_idx,
  output beat_t                         o_new_beat,
  output logic                          o_new_flit_end,
  output logic                          o_new_flit_data,
  output flit_tags_t                    o_new_flit_tags,
  input  logic                          i_ack_valid,
  input  seq_t                          i_ack_seq,
  input  logic                          i_nak_req,
  output logic                          o_nak_sent,
  input  cred_field_t                   i_cred_field,
  output logic                          o_cred_field_taken,
  output data_words_t                   o_tx_logical,
  output phy_words_t                    o_tx_pattern_word
);

endmodule
