// ============================================================================
// hsd_sb_rsp.sv : sideband responder with response cache
// ============================================================================

module hsd_sb_rsp
  import hsd_pkg::*;
#(
    parameter sb_op_e RSP_OP       = SB_OP_TRSP,
    parameter logic   HELLO_BYPASS = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Received requests of this kind
    input  logic    i_rx_valid,
    input  sb_msg_t i_rx_msg,
    input  logic    i_cache_clear,
    output logic    o_hello,

    // Upper unit
    output logic        o_ind_valid,
    output sb_payload_t o_ind_payload,
    input  logic        i_rsp_valid,
    input  sb_payload_t i_rsp_payload,

    // Transmit arbiter
    output logic    o_tx_req,
    output sb_msg_t o_tx_msg,
    input  logic    i_tx_grant
);

  // Cycles the upper unit may take to answer an indication
  localparam int unsigned RSP_WAIT_CYCLES = 32;
  localparam int unsigned WAIT_W = $clog2(RSP_WAIT_CYCLES);

  typedef enum logic [1:0] {
    RSP_IDLE = 2'd0,
    RSP_WAIT = 2'd1,
    RSP_SEND = 2'd2
  } rsp_state_e;

  rsp_state_e               state_r;
  logic                     first_r;
  logic        [WAIT_W-1:0] wait_r;
  sb_msg_t                  req_r;
  logic                     req_hello_r;
  logic                     cache_valid_r;
  sb_msg_t                  cache_req_r;
  sb_payload_t              cache_rsp_r;
  logic                     hello_r;

  logic                     rx_hello;
  logic                     rx_hit;
  logic                     take;
  logic                     answered;
  logic                     abandoned;

  assign rx_hello = HELLO_BYPASS && (i_rx_msg.payload[3:0] == SB_TCODE_HELLO);
  assign rx_hit = cache_valid_r && !rx_hello && (i_rx_msg == cache_req_r);
  assign take = i_rx_valid && (state_r == RSP_IDLE);
  assign answered = (state_r == RSP_WAIT) && i_rsp_valid;
  // An indication left unanswered is dropped so the responder cannot hang,
  // and the requester's resend presents it again.
  assign abandoned = (state_r == RSP_WAIT) && !i_rsp_valid && (int'(wait_r) == RSP_WAIT_CYCLES - 1);

  // Responder state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= RSP_IDLE;
      first_r     <= 1'b0;
      wait_r      <= '0;
      req_r       <= '0;
      req_hello_r <= 1'b0;
    end else begin
      first_r <= 1'b0;
      unique case (state_r)
        RSP_IDLE: begin
          if (take) begin
            req_r       <= i_rx_msg;
            req_hello_r <= rx_hello;
            wait_r      <= '0;
            if (rx_hit) begin
              state_r <= RSP_SEND;
            end else begin
              state_r <= RSP_WAIT;
              first_r <= 1'b1;
            end
          end
        end
        RSP_WAIT: begin
          if (answered) state_r <= RSP_SEND;
          else if (abandoned) state_r <= RSP_IDLE;
          else wait_r <= wait_r + 1'b1;
        end
        RSP_SEND: begin
          if (i_tx_grant) state_r <= RSP_IDLE;
        end
        default: state_r <= RSP_IDLE;
      endcase
    end
  end

  // Response cache: a hello is answered but never cached, and it clears
  // both caches even when it is dropped, so that a partner that was reset
  // is always heard.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cache_valid_r <= 1'b0;
      cache_req_r   <= '0;
      cache_rsp_r   <= '0;
    end else begin
      if (answered) begin
        cache_req_r   <= req_r;
        cache_rsp_r   <= i_rsp_payload;
        cache_valid_r <= !req_hello_r;
      end
      if (i_cache_clear || (i_rx_valid && rx_hello)) cache_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hello_r <= 1'b0;
    else hello_r <= i_rx_valid && rx_hello;
  end

  assign o_hello          = hello_r;
  assign o_ind_valid      = first_r;
  assign o_ind_payload    = req_r.payload;

  assign o_tx_req         = (state_r == RSP_SEND);
  assign o_tx_msg.payload = cache_rsp_r;
  assign o_tx_msg.tag     = cache_req_r.tag;
  assign o_tx_msg.opcode  = RSP_OP;

  // verilog_format: off
`ifndef SYNTHESIS
  a_grant_needs_req: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_tx_grant |-> (state_r == RSP_SEND))
    else $error("hsd_sb_rsp: grant without a pending response");
  a_answer_in_wait: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_rsp_valid |-> (state_r == RSP_WAIT))
    else $error("hsd_sb_rsp: answer without an indication");
  a_answer_bound: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !abandoned)
    else $error("hsd_sb_rsp: upper unit did not answer within the bound");
  a_cache_never_hello: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    cache_valid_r && HELLO_BYPASS |-> (cache_req_r.payload[3:0] != SB_TCODE_HELLO))
    else $error("hsd_sb_rsp: hello held in the response cache");
`endif
  // verilog_format: on

endmodule
