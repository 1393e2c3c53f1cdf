// ============================================================================
// hsd_sb.sv : sideband link, requesters and responders
// ============================================================================

module hsd_sb
  import hsd_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic               o_sb_clk,
    output logic               o_sb_data,
    input  logic               i_sb_clk,
    input  logic               i_sb_data,
    input  logic        [15:0] i_timeout,
    input  logic        [ 3:0] i_retry_limit,
    input  logic               i_treq_valid,
    input  sb_payload_t        i_treq_payload,
    output logic               o_treq_ready,
    output logic               o_trsp_valid,
    output sb_payload_t        o_trsp_payload,
    output logic               o_treq_fail,
    output logic               o_tind_valid,
    output sb_payload_t        o_tind_payload,
    output logic               o_tind_hello,
    input  logic               i_tind_rsp_valid,
    input  sb_payload_t        i_tind_rsp_payload,
    input  logic               i_rreq_valid,
    input  sb_payload_t        i_rreq_payload,
    output logic               o_rreq_ready,
    output logic               o_rrsp_valid,
    output sb_payload_t        o_rrsp_payload,
    output logic               o_rreq_fail,
    output logic               o_rind_valid,
    output sb_payload_t        o_rind_payload,
    input  logic               i_rind_rsp_valid,
    input  sb_payload_t        i_rind_rsp_payload,
    output logic               o_evt_crc_err,
    output logic               o_evt_retry,
    output logic               o_evt_give_up
);

  // ==========================================================================
  // Wire layer
  // ==========================================================================

  logic    tx_ready;
  logic    tx_start;
  sb_msg_t tx_msg;
  logic    rx_valid;
  sb_msg_t rx_msg;

  hsd_sb_tx u_tx (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (tx_start),
      .i_msg    (tx_msg),
      .o_ready  (tx_ready),
      .o_sb_clk (o_sb_clk),
      .o_sb_data(o_sb_data)
  );

  hsd_sb_rx u_rx (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_sb_clk (i_sb_clk),
      .i_sb_data(i_sb_data),
      .o_valid  (rx_valid),
      .o_msg    (rx_msg),
      .o_crc_err(o_evt_crc_err)
  );

  // Received message dispatch
  logic rx_treq;
  logic rx_trsp;
  logic rx_rreq;
  logic rx_rrsp;

  assign rx_treq = rx_valid && (rx_msg.opcode == SB_OP_TREQ);
  assign rx_trsp = rx_valid && (rx_msg.opcode == SB_OP_TRSP);
  assign rx_rreq = rx_valid && (rx_msg.opcode == SB_OP_RREQ);
  assign rx_rrsp = rx_valid && (rx_msg.opcode == SB_OP_RRSP);

  // ==========================================================================
  // Requesters
  // ==========================================================================

  // After a reset, requests wait until every response that the partner may
  // still send for requests of before the reset has arrived, because the
  // restarted tags would match them.
  localparam int unsigned QUIET_CYCLES = 2048;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  logic [QUIET_W-1:0] quiet_r;
  logic               quiet_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) quiet_r <= '0;
    else if (!quiet_done) quiet_r <= quiet_r + 1'b1;
  end

  assign quiet_done = (int'(quiet_r) == QUIET_CYCLES);


  logic    treq_tx_req;
  sb_msg_t treq_tx_msg;
  logic    treq_tx_grant;
  logic    treq_retry;
  logic    rreq_tx_req;
  sb_msg_t rreq_tx_msg;
  logic    rreq_tx_grant;
  logic    rreq_retry;

  hsd_sb_req #(
      .REQ_OP(SB_OP_TREQ)
  ) u_treq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_timeout    (i_timeout),
      .i_retry_limit(i_retry_limit),
      .i_enable     (quiet_done),
      .i_req_valid  (i_treq_valid),
      .i_req_payload(i_treq_payload),
      .o_req_ready  (o_treq_ready),
      .o_rsp_valid  (o_trsp_valid),
      .o_rsp_payload(o_trsp_payload),
      .o_fail       (o_treq_fail),
      .i_rx_valid   (rx_trsp),
      .i_rx_tag     (rx_msg.tag),
      .i_rx_payload (rx_msg.payload),
      .o_tx_req     (treq_tx_req),
      .o_tx_msg     (treq_tx_msg),
      .i_tx_grant   (treq_tx_grant),
      .o_evt_retry  (treq_retry)
  );

  hsd_sb_req #(
      .REQ_OP(SB_OP_RREQ)
  ) u_rreq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_timeout    (i_timeout),
      .i_retry_limit(i_retry_limit),
      .i_enable     (quiet_done),
      .i_req_valid  (i_rreq_valid),
      .i_req_payload(i_rreq_payload),
      .o_req_ready  (o_rreq_ready),
      .o_rsp_valid  (o_rrsp_valid),
      .o_rsp_payload(o_rrsp_payload),
      .o_fail       (o_rreq_fail),
      .i_rx_valid   (rx_rrsp),
      .i_rx_tag     (rx_msg.tag),
      .i_rx_payload (rx_msg.payload),
      .o_tx_req     (rreq_tx_req),
      .o_tx_msg     (rreq_tx_msg),
      .i_tx_grant   (rreq_tx_grant),
      .o_evt_retry  (rreq_retry)
  );

  // ==========================================================================
  // Responders
  // ==========================================================================

  logic    trsp_tx_req;
  sb_msg_t trsp_tx_msg;
  logic    trsp_tx_grant;
  logic    rrsp_tx_req;
  sb_msg_t rrsp_tx_msg;
  logic    rrsp_tx_grant;
  logic    hello_seen;

  hsd_sb_rsp #(
      .RSP_OP      (SB_OP_TRSP),
      .HELLO_BYPASS(1'b1)
  ) u_trsp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rx_valid   (rx_treq),
      .i_rx_msg     (rx_msg),
      .i_cache_clear(1'b0),
      .o_hello      (hello_seen),
      .o_ind_valid  (o_tind_valid),
      .o_ind_payload(o_tind_payload),
      .i_rsp_valid  (i_tind_rsp_valid),
      .i_rsp_payload(i_tind_rsp_payload),
      .o_tx_req     (trsp_tx_req),
      .o_tx_msg     (trsp_tx_msg),
      .i_tx_grant   (trsp_tx_grant)
  );

  hsd_sb_rsp #(
      .RSP_OP      (SB_OP_RRSP),
      .HELLO_BYPASS(1'b0)
  ) u_rrsp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rx_valid   (rx_rreq),
      .i_rx_msg     (rx_msg),
      .i_cache_clear(hello_seen),
      // Register requests carry no hello
      /* verilator lint_off PINCONNECTEMPTY */
      .o_hello      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_ind_valid  (o_rind_valid),
      .o_ind_payload(o_rind_payload),
      .i_rsp_valid  (i_rind_rsp_valid),
      .i_rsp_payload(i_rind_rsp_payload),
      .o_tx_req     (rrsp_tx_req),
      .o_tx_msg     (rrsp_tx_msg),
      .i_tx_grant   (rrsp_tx_grant)
  );

  assign o_tind_hello  = o_tind_valid && (o_tind_payload[3:0] == SB_TCODE_HELLO);

  // ==========================================================================
  // Transmit priority: responses, training requests, register requests
  // ==========================================================================

  assign trsp_tx_grant = tx_ready && trsp_tx_req;
  assign rrsp_tx_grant = tx_ready && !trsp_tx_req && rrsp_tx_req;
  assign treq_tx_grant = tx_ready && !trsp_tx_req && !rrsp_tx_req && treq_tx_req;
  assign rreq_tx_grant = tx_ready && !trsp_tx_req && !rrsp_tx_req && !treq_tx_req && rreq_tx_req;

  assign tx_start      = trsp_tx_grant || rrsp_tx_grant || treq_tx_grant || rreq_tx_grant;

  always_comb begin
    if (trsp_tx_req) tx_msg = trsp_tx_msg;
    else if (rrsp_tx_req) tx_msg = rrsp_tx_msg;
    else if (treq_tx_req) tx_msg = treq_tx_msg;
    else tx_msg = rreq_tx_msg;
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  // Both requesters can give up in one cycle, so the second is reported in
  // the next cycle to keep the count exact.
  logic give_up_both_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) give_up_both_r <= 1'b0;
    else give_up_both_r <= o_treq_fail && o_rreq_fail;
  end

  assign o_evt_retry   = treq_retry || rreq_retry;
  assign o_evt_give_up = o_treq_fail || o_rreq_fail || give_up_both_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_grant: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $onehot0({trsp_tx_grant, rrsp_tx_grant, treq_tx_grant, rreq_tx_grant}))
    else $error("hsd_sb: more than one transmit grant");
  a_one_retry: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !(treq_retry && rreq_retry))
    else $error("hsd_sb: two resends in one cycle");
`endif
  // verilog_format: on

endmodule
