// ============================================================================
// hsd_rx.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_rx
  import hsd_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  data_words_t               i_word,
  input  logic [NUM_DATA_LANES-1:0] i_marker,
  input  logic                      i_half,
  input  ltsm_state_e               i_state,
  input  logic                      i_link_clear,
  input  logic [9:0]                i_nak_timeout,
  input  logic [3:0]                i_burst_count,
  input  logic [7:0]                i_burst_window,
  output logic                      o_chunk_valid,
  output chunk_tag_e                o_chunk_tag,
  output logic                      o_chunk_short,
  output chunk_t                    o_chunk,
  output logic                      o_hdr_valid,
  output logic                      o_hdr_ack_valid,
  output seq_t                      o_hdr_ack,
  output logic                      o_hdr_nak,
  output logic                      o_cred_valid,
  output cred_field_t               o_cred_field,
  output logic                      o_ack_valid,
  output seq_t                      o_ack_seq,
  output logic                      o_nak_req,
  input  logic                      i_nak_sent,
  output logic                      o_framed,
  output logic                      o_lost_lock,
  output logic                      o_crc_burst,
  output logic                      o_evt_crc_err,
  output logic                      o_evt_proto_err,
  output logic                      o_evt_marker_miss
);

endmodule
