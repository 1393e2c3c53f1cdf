// ============================================================================
// hsd_ltsm_report.sv : training reports and hello handshake
// ============================================================================

module hsd_ltsm_report
  import hsd_pkg::*;
#(
    parameter int unsigned NUM_MODULES = 1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    output logic                                         o_treq_valid,
    output sb_payload_t                                  o_treq_payload,
    input  logic                                         i_treq_ready,
    input  logic                                         i_trsp_valid,
    input  sb_payload_t                                  i_trsp_payload,
    input  logic                                         i_tind_valid,
    input  sb_payload_t                                  i_tind_payload,
    input  logic                                         i_tind_hello,
    output logic                                         o_tind_rsp_valid,
    output sb_payload_t                                  o_tind_rsp_payload,
    input  ltsm_state_e                                  i_state,
    input  logic                                         i_link_up,
    input  logic                                         i_pm_enable,
    input  pm_exit_t                                     i_pm_exit_blocks,
    input  logic                                         i_post,
    input  logic                                         i_post_load,
    input  hsd_ltsm_pkg::report_data_t                   i_post_data,
    input  logic                                         i_resend,
    input  logic                                         i_step,
    input  hsd_ltsm_pkg::tcode_t                         i_step_code,
    input  logic                                         i_step_ready,
    input  hsd_ltsm_pkg::report_data_t                   i_step_data,
    input  logic                                         i_down,
    input  logic                                         i_restart,
    input  logic                                         i_restart_hello,
    output hsd_ltsm_pkg::tcode_t                         o_code,
    output logic                                         o_report_idle,
    output logic                                         o_step_done,
    output logic                                         o_own_sel_enable,
    output logic                                         o_own_fec_request,
    output logic                                         o_hello_new,
    output logic                                         o_hello_fresh,
    output logic                                         o_hello_resend,
    output logic                                         o_hello_done,
    output logic                                         o_partner_prbs,
    output logic                                         o_partner_retrain,
    output phy_mask_t                  [NUM_MODULES-1:0] o_partner_good,
    output logic                                         o_partner_apart,
    output logic                                         o_partner_fec,
    output hsd_ltsm_pkg::param_t                         o_partner_param,
    output hsd_ltsm_pkg::pm_param_t                      o_partner_pm
);

  import hsd_ltsm_pkg::*;

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Own report of the current step
  tcode_t                         code_r;
  tcode_t                         code_nxt;
  report_data_t                   data_r;
  report_data_t                   data_nxt;
  logic                           pend_r;
  logic                           pend_nxt;
  logic                           sent_r;
  logic                           sent_nxt;
  logic                           acked_r;
  logic                           acked_nxt;

  // Partner reports
  logic         [   NUM_CODE-1:0] rcvd_r;
  logic         [   NUM_CODE-1:0] rcvd_nxt;
  phy_mask_t    [NUM_MODULES-1:0] partner_good_r;
  phy_mask_t    [NUM_MODULES-1:0] partner_good_nxt;
  logic                           partner_fec_r;
  logic                           partner_fec_nxt;
  param_t                         partner_param_r;
  param_t                         partner_param_nxt;
  pm_param_t                      partner_pm_r;
  pm_param_t                      partner_pm_nxt;

  // Hello handshake
  logic         [  SESSION_W-1:0] session_r;
  logic         [  SESSION_W-1:0] session_nxt;
  hello_t                         last_hello_r;
  hello_t                         last_hello_nxt;
  logic                           heard_r;
  logic                           heard_nxt;
  logic         [    SESSION_W:0] sent_echo_r;
  logic         [    SESSION_W:0] sent_echo_nxt;

  // Answers
  logic                           tind_rsp_valid_r;
  sb_payload_t                    tind_rsp_payload_r;
  sb_payload_t                    tind_rsp_payload;
  pm_param_t                      own_pm;

  // ==========================================================================
  // Decoded inputs
  // ==========================================================================

  tcode_t                         tind_code;
  hello_t                         tind_hello_info;
  hello_t                         own_hello;
  logic                           hello_in;
  logic                           hello_new;
  logic                           report_in;
  logic                           handshake;
  logic                           partner_echo_ok;
  logic         [    SESSION_W:0] partner_id;

  // Answer state fields are informational
  logic                           unused_payload;
  assign unused_payload = ^i_trsp_payload[SB_PAYLOAD_W-1:TCODE_W];

  assign tind_code = i_tind_payload[TCODE_W-1:0];
  assign tind_hello_info = i_tind_payload[TCODE_W+:HELLO_W];
  assign hello_in = i_tind_valid && i_tind_hello;
  assign hello_new = hello_in && (!heard_r || (tind_hello_info != last_hello_r));
  assign report_in = i_tind_valid && !i_tind_hello;
  assign handshake = pend_r && i_treq_ready;

  assign partner_id = {heard_r, last_hello_r.session};
  assign partner_echo_ok = heard_r && last_hello_r.echo_valid && (last_hello_r.echo == session_r);

  assign own_hello.fresh = !i_link_up;
  assign own_hello.session = session_r;
  assign own_hello.echo_valid = heard_r;
  assign own_hello.echo = last_hello_r.session;

  // ==========================================================================
  // Next report state
  // ==========================================================================

  always_comb begin
    code_nxt          = code_r;
    data_nxt          = data_r;
    pend_nxt          = pend_r;
    sent_nxt          = sent_r;
    acked_nxt         = acked_r;
    rcvd_nxt          = rcvd_r;
    partner_good_nxt  = partner_good_r;
    partner_fec_nxt   = partner_fec_r;
    partner_param_nxt = partner_param_r;
    partner_pm_nxt    = partner_pm_r;
    session_nxt       = session_r;
    last_hello_nxt    = last_hello_r;
    heard_nxt         = heard_r;
    sent_echo_nxt     = sent_echo_r;

    // Own report handshake and answer
    if (handshake) begin
      pend_nxt      = 1'b0;
      sent_nxt      = 1'b1;
      sent_echo_nxt = partner_id;
    end
    if (i_trsp_valid && sent_r && (i_trsp_payload[TCODE_W-1:0] == code_r)) begin
      acked_nxt = 1'b1;
      if (code_r == TC_PARAM) partner_pm_nxt = i_trsp_payload[RSP_PM_LSB+:PM_PARAM_W];
    end

    // Partner reports
    if (report_in && (int'(tind_code) < NUM_CODE)) begin
      rcvd_nxt[tind_code[2:0]] = 1'b1;
      if (tind_code == TC_REPAIR) begin
        for (int m = 0; m < NUM_MODULES; m++) begin
          partner_good_nxt[m] = i_tind_payload[TCODE_W+m*BOND_LANES_LSB+:NUM_PHY_LANES];
        end
      end
      if (tind_code == TC_REPAIR) partner_fec_nxt = i_tind_payload[REPAIR_FEC_BIT];
      if (tind_code == TC_PARAM) partner_param_nxt = i_tind_payload[TCODE_W+:PARAM_W];
    end

    // A new hello starts a new epoch, so reports heard before it are stale
    if (hello_in) begin
      last_hello_nxt = tind_hello_info;
      heard_nxt      = 1'b1;
    end
    if (hello_new) rcvd_nxt = '0;

    // Requests of the state machine
    if (i_post) begin
      pend_nxt = 1'b1;
      if (i_post_load) data_nxt = i_post_data;
    end

    if (i_resend) begin
      pend_nxt  = 1'b1;
      sent_nxt  = 1'b0;
      acked_nxt = 1'b0;
    end

    // The next step clears the partner flag of the step just done and loads
    // the own report, which waits in pend_r until it is ready.
    if (i_step) begin
      rcvd_nxt[code_r[2:0]] = 1'b0;
      code_nxt              = i_step_code;
      pend_nxt              = i_step_ready;
      sent_nxt              = 1'b0;
      acked_nxt             = 1'b0;
      data_nxt              = i_step_data;
    end

    if (i_down) partner_pm_nxt = '0;

    if (i_restart) begin
      code_nxt  = TC_HELLO;
      sent_nxt  = 1'b0;
      acked_nxt = 1'b0;
      pend_nxt  = i_restart_hello;
      if (i_restart_hello) session_nxt = session_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r          <= TC_HELLO;
      data_r          <= '0;
      pend_r          <= 1'b0;
      sent_r          <= 1'b0;
      acked_r         <= 1'b0;
      rcvd_r          <= '0;
      partner_good_r  <= '0;
      partner_fec_r   <= 1'b0;
      partner_param_r <= '0;
      partner_pm_r    <= '0;
      session_r       <= '0;
      last_hello_r    <= '0;
      heard_r         <= 1'b0;
      sent_echo_r     <= '0;
    end else begin
      code_r          <= code_nxt;
      data_r          <= data_nxt;
      pend_r          <= pend_nxt;
      sent_r          <= sent_nxt;
      acked_r         <= acked_nxt;
      rcvd_r          <= rcvd_nxt;
      partner_good_r  <= partner_good_nxt;
      partner_fec_r   <= partner_fec_nxt;
      partner_param_r <= partner_param_nxt;
      partner_pm_r    <= partner_pm_nxt;
      session_r       <= session_nxt;
      last_hello_r    <= last_hello_nxt;
      heard_r         <= heard_nxt;
      sent_echo_r     <= sent_echo_nxt;
    end
  end

  // Partner apart flag, taken with its REPAIR good set
  if (NUM_MODULES > 1) begin : g_apart
    logic partner_apart_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) partner_apart_r <= 1'b0;
      else if (report_in && (tind_code == TC_REPAIR)) begin
        partner_apart_r <= i_tind_payload[TCODE_W+BOND_APART_BIT];
      end
    end

    assign o_partner_apart = partner_apart_r;
  end else begin : g_single
    assign o_partner_apart = 1'b0;
  end

  // ==========================================================================
  // Answers to partner requests
  // ==========================================================================

  // Own idle parameters, exit length at least the minimum
  assign own_pm.support = i_pm_enable;
  assign own_pm.exit_blocks = (i_pm_exit_blocks < PM_EXIT_W'(PM_EXIT_MIN)) ? PM_EXIT_W'(PM_EXIT_MIN)
                                                                            : i_pm_exit_blocks;

  always_comb begin
    tind_rsp_payload = SB_PAYLOAD_W'({i_state, tind_code});
    if (tind_code == TC_PARAM) tind_rsp_payload[RSP_PM_LSB+:PM_PARAM_W] = own_pm;
  end

  // Every training request is answered in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tind_rsp_valid_r   <= 1'b0;
      tind_rsp_payload_r <= '0;
    end else begin
      tind_rsp_valid_r <= i_tind_valid;
      if (i_tind_valid) begin
        tind_rsp_payload_r <= tind_rsp_payload;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_treq_valid = pend_r;
  assign o_treq_payload     = (code_r == TC_HELLO) ? SB_PAYLOAD_W'({own_hello, TC_HELLO})
                                                   : {data_r, code_r};
  assign o_tind_rsp_valid = tind_rsp_valid_r;
  assign o_tind_rsp_payload = tind_rsp_payload_r;

  assign o_code = code_r;
  assign o_report_idle = !pend_r && !sent_r;
  assign o_step_done = acked_r && rcvd_r[code_r[2:0]];
  assign o_own_sel_enable = data_r[PARAM_W-1];
  assign o_own_fec_request = data_r[REPAIR_W-1];

  // Own hello must carry the partner's latest session, and the partner's
  // hello must carry ours.
  assign o_hello_new = hello_new;
  assign o_hello_fresh = hello_in && tind_hello_info.fresh;
  assign o_hello_resend = acked_r && (sent_echo_r != partner_id);
  assign o_hello_done = acked_r && partner_echo_ok && !hello_in;

  assign o_partner_prbs = rcvd_r[TC_PRBS[2:0]];
  assign o_partner_retrain = rcvd_r[TC_RETRAIN[2:0]];
  assign o_partner_good = partner_good_r;
  assign o_partner_fec = partner_fec_r;
  assign o_partner_param = partner_param_r;
  assign o_partner_pm = partner_pm_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_ack_needs_sent: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    acked_r |-> sent_r)
    else $error("hsd_ltsm: report acknowledged before it was sent");
`endif
  // verilog_format: on

endmodule
