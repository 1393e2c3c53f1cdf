// ============================================================================
// hsd_credit_small.sv : credit unit with narrow counts for proofs
// ============================================================================

module hsd_credit_small
  import hsd_pkg::*;
#(
    parameter int unsigned CNT_W = 4
) (
    input logic i_clk
);

  typedef logic [CNT_W-1:0] cnt_t;

  typedef struct packed {
    logic [2:0] cls;
    cnt_t       count;
  } entry_t;

  typedef struct packed {
    entry_t rotate;
    entry_t pending;
  } field_t;

  // Free inputs of the proof
  (* anyseq *)logic                                     rst_n;
  (* anyseq *)logic                                     link_clear;
  (* anyseq *)logic                                     pool_load;
  (* anyseq *)cnt_t   [NUM_CLASSES-1:0]                 partner_pool;
  (* anyseq *)logic   [NUM_CLASSES-1:0]                 req_valid;
  (* anyseq *)logic   [NUM_CLASSES-1:0][CRED_REQ_W-1:0] req_slots;
  (* anyseq *)logic   [NUM_CLASSES-1:0][CRED_RET_W-1:0] ret;
  (* anyseq *)logic                                     tx_field_taken;
  (* anyseq *)logic                                     rx_field_valid;
  (* anyseq *)field_t                                   rx_field;

  logic   [NUM_CLASSES-1:0]                 gnt;
  field_t                                   tx_field;
  cnt_t   [NUM_CLASSES-1:0]                 avail;

  hsd_credit #(
      .cnt_t  (cnt_t),
      .field_t(field_t)
  ) u_credit (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_link_clear    (link_clear),
      .i_pool_load     (pool_load),
      .i_partner_pool  (partner_pool),
      .i_req_valid     (req_valid),
      .i_req_slots     (req_slots),
      .o_gnt           (gnt),
      .i_ret           (ret),
      .o_tx_field      (tx_field),
      .i_tx_field_taken(tx_field_taken),
      .i_rx_field_valid(rx_field_valid),
      .i_rx_field      (rx_field),
      .o_avail         (avail)
  );

endmodule
