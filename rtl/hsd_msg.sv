// ============================================================================
// hsd_msg.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_msg
  import hsd_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_msg_tx_valid,
  input  logic [1:0]                 i_msg_tx_class,
  input  logic [511:0]               i_msg_tx_data,
  output logic [3:0]                 o_msg_tx_credit,
  output logic                       o_msg_rx_valid,
  output logic [1:0]                 o_msg_rx_class,
  output logic [511:0]               o_msg_rx_data,
  input  logic [3:0]                 i_msg_rx_credit,
  input  logic                       i_st_tx_tvalid,
  output logic                       o_st_tx_tready,
  input  logic [511:0]               i_st_tx_tdata,
  input  logic [63:0]                i_st_tx_tkeep,
  input  logic                       i_st_tx_tlast,
  output logic                       o_st_rx_tvalid,
  input  logic                       i_st_rx_tready,
  output logic [511:0]               o_st_rx_tdata,
  output logic [63:0]                o_st_rx_tkeep,
  output logic                       o_st_rx_tlast,
  input  logic                       i_link_up,
  input  logic                       i_link_active,
  input  logic                       i_link_clear,
  output logic [1:0]                 o_egr_valid,
  output logic [1:0]                 o_egr_more,
  output logic [1:0][2:0]            o_egr_count,
  output chunk_t [1:0]               o_egr_slots,
  input  logic [1:0]                 i_egr_take,
  input  logic                       i_egr_short,
  input  logic                       i_ing_valid,
  input  chunk_tag_e                 i_ing_tag,
  input  logic                       i_ing_short,
  input  chunk_t                     i_ing_chunk,
  output logic [4:0]                 o_cred_req_valid,
  output logic [4:0][CRED_REQ_W-1:0] o_cred_req_slots,
  input  logic [4:0]                 i_cred_gnt,
  output logic [4:0][CRED_RET_W-1:0] o_cred_ret,
  output logic                       o_evt_msg_discard,
  output logic                       o_evt_stream_discard
);

endmodule
