// ============================================================================
// hsd_sb_req.sv : sideband requester with timeout and resend
// ============================================================================

module hsd_sb_req
  import hsd_pkg::*;
#(
    parameter sb_op_e REQ_OP = SB_OP_TREQ
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [15:0] i_timeout,
    input logic [ 3:0] i_retry_limit,
    input logic        i_enable,

    // Upper unit
    input  logic        i_req_valid,
    input  sb_payload_t i_req_payload,
    output logic        o_req_ready,
    output logic        o_rsp_valid,
    output sb_payload_t o_rsp_payload,
    output logic        o_fail,

    // Received responses of this kind
    input logic                       i_rx_valid,
    input logic        [SB_TAG_W-1:0] i_rx_tag,
    input sb_payload_t                i_rx_payload,

    // Transmit arbiter
    output logic    o_tx_req,
    output sb_msg_t o_tx_msg,
    input  logic    i_tx_grant,
    output logic    o_evt_retry
);

  logic                       busy_r;
  logic                       send_r;
  logic                       resend_r;
  logic        [SB_TAG_W-1:0] tag_r;
  sb_payload_t                payload_r;
  logic        [        15:0] timer_r;
  logic        [         3:0] retries_r;
  logic                       rsp_valid_r;
  sb_payload_t                rsp_payload_r;
  logic                       fail_r;

  logic                       accept;
  logic                       match;
  logic                       expired;

  assign accept  = i_req_valid && !busy_r && i_enable;
  assign match   = busy_r && i_rx_valid && (i_rx_tag == tag_r);
  assign expired = busy_r && !send_r && !match && (timer_r >= i_timeout);

  // Request state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      send_r    <= 1'b0;
      resend_r  <= 1'b0;
      tag_r     <= '0;
      payload_r <= '0;
      timer_r   <= '0;
      retries_r <= '0;
    end else if (accept) begin
      busy_r    <= 1'b1;
      send_r    <= 1'b1;
      resend_r  <= 1'b0;
      tag_r     <= tag_r + 1'b1;
      payload_r <= i_req_payload;
      retries_r <= '0;
    end else if (match) begin
      busy_r <= 1'b0;
      send_r <= 1'b0;
    end else if (expired) begin
      if (retries_r >= i_retry_limit) begin
        busy_r <= 1'b0;
      end else begin
        send_r    <= 1'b1;
        resend_r  <= 1'b1;
        retries_r <= retries_r + 1'b1;
      end
    end else if (send_r && i_tx_grant) begin
      send_r  <= 1'b0;
      timer_r <= '0;
    end else if (busy_r && !send_r && (timer_r != '1)) begin
      timer_r <= timer_r + 1'b1;
    end
  end

  // Results to the upper unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r   <= 1'b0;
      rsp_payload_r <= '0;
      fail_r        <= 1'b0;
    end else begin
      rsp_valid_r <= match;
      fail_r      <= expired && (retries_r >= i_retry_limit);
      if (match) rsp_payload_r <= i_rx_payload;
    end
  end

  assign o_req_ready      = !busy_r && i_enable;
  assign o_rsp_valid      = rsp_valid_r;
  assign o_rsp_payload    = rsp_payload_r;
  assign o_fail           = fail_r;

  assign o_tx_req         = send_r;
  assign o_tx_msg.payload = payload_r;
  assign o_tx_msg.tag     = tag_r;
  assign o_tx_msg.opcode  = REQ_OP;
  assign o_evt_retry      = send_r && resend_r && i_tx_grant;

  // verilog_format: off
`ifndef SYNTHESIS
  a_grant_needs_req: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_tx_grant |-> send_r)
    else $error("hsd_sb_req: grant without a pending frame");
  a_one_result: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !(rsp_valid_r && fail_r))
    else $error("hsd_sb_req: response and failure together");
  a_send_needs_request: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    send_r |-> busy_r)
    else $error("hsd_sb_req: frame pending with no request outstanding");
`endif
  // verilog_format: on

endmodule
