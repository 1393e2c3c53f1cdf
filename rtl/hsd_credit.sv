// ============================================================================
// hsd_credit.sv : UNIT DESCRIPTION
// ============================================================================

module hsd_credit
  import hsd_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_link_clear,
  input  logic                                   i_pool_load,
  input  pool_vec_t                              i_partner_pool,
  input  logic [NUM_CLASSES-1:0]                 i_req_valid,
  input  logic [NUM_CLASSES-1:0][CRED_REQ_W-1:0] i_req_slots,
  output logic [NUM_CLASSES-1:0]                 o_gnt,
  input  logic [NUM_CLASSES-1:0][CRED_RET_W-1:0] i_ret,
  output cred_field_t                            o_tx_field,
  input  logic                                   i_tx_field_taken,
  input  logic                                   i_rx_field_valid,
  input  cred_field_t                            i_rx_field,
  output pool_vec_t                              o_avail
);

endmodule
