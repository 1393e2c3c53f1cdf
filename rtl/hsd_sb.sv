// ============================================================================
// hsd_sb.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_sb
  import hsd_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  output logic        o_sb_clk,
  output logic        o_sb_data,
  input  logic        i_sb_clk,
  input  logic        i_sb_data,
  input  logic [15:0] i_timeout,
  input  logic [3:0]  i_retry_limit,
  input  logic        i_treq_valid,
  input  sb_payload_t i_treq_payload,
  output logic        o_treq_ready,
  output logic        o_trsp_valid,
  output sb_payload_t o_trsp_payload,
  output logic        o_treq_fail,
  output logic        o_tind_valid,
  output sb_payload_t o_tind_payload,
  output logic        o_tind_hello,
  input  logic        i_tind_rsp_valid,
  input  sb_payload_t i_tind_rsp_payload,
  input  logic        i_rreq_valid,
  input  sb_payload_t i_rreq_payload,
  output logic        o_rreq_ready,
  output logic        o_rrsp_valid,
  output sb_payload_t o_rrsp_payload,
  output logic        o_rreq_fail,
  output logic        o_rind_valid,
  output sb_payload_t o_rind_payload,
  input  logic        i_rind_rsp_valid,
  input  sb_payload_t i_rind_rsp_payload,
  output logic        o_evt_crc_err,
  output logic        o_evt_retry,
  output logic        o_evt_give_up
);

endmodule
