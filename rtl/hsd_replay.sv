// ============================================================================
// hsd_replay.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_replay
  import hsd_pkg::*;
(
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic         i_link_clear,
  input  logic         i_link_active,
  input  logic         i_replay_all,
  input  logic [11:0]  i_timeout,
  output replay_mode_e o_mode,
  output seq_t         o_seq,
  output beat_t        o_beat,
  output flit_tags_t   o_tags,
  input  logic         i_beat_pre,
  input  beat_idx_t    i_beat_pre_idx,
  input  logic         i_new_beat_valid,
  input  beat_idx_t    i_new_beat_idx,
  input  beat_t        i_new_beat,
  input  logic         i_new_flit_end,
  input  logic         i_new_flit_data,
  input  flit_tags_t   i_new_flit_tags,
  input  logic         i_hdr_valid,
  input  logic         i_hdr_ack_valid,
  input  seq_t         i_hdr_ack,
  input  logic         i_hdr_nak,
  output logic         o_timeout_burst,
  output logic         o_evt_nak_rcvd,
  output logic         o_evt_replay,
  output logic         o_evt_timeout
);

endmodule
