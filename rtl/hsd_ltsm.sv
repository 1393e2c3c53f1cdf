// ============================================================================
// hsd_ltsm.sv : link training state machine
// ============================================================================

module hsd_ltsm
  import hsd_pkg::*;
#(
    parameter int unsigned HOLD_OFF_CYCLES = 256,
    parameter int unsigned STABLE_CYCLES   = 256,
    parameter int unsigned HELLO_TIMEOUT   = 65536,
    parameter int unsigned SWEEP_TIMEOUT   = 98304,
    parameter int unsigned STEP_TIMEOUT    = 65536,
    parameter int unsigned FRAME_TIMEOUT   = 65536,
    parameter int unsigned NUM_MODULES     = 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_train_enable,
    input  logic                             i_sw_retrain,
    input  logic           [            3:0] i_retrain_limit,
    input  phy_mask_t      [NUM_MODULES-1:0] i_phy_clk_good,
    input  phy_mask_t      [NUM_MODULES-1:0] i_phy_rx_valid,
    output logic                             o_treq_valid,
    output sb_payload_t                      o_treq_payload,
    input  logic                             i_treq_ready,
    input  logic                             i_trsp_valid,
    input  sb_payload_t                      i_trsp_payload,
    input  logic                             i_treq_fail,
    input  logic                             i_tind_valid,
    input  sb_payload_t                      i_tind_payload,
    input  logic                             i_tind_hello,
    output logic                             o_tind_rsp_valid,
    output sb_payload_t                      o_tind_rsp_payload,
    input  logic                             i_rreq_fail,
    output phy_mask_t      [NUM_MODULES-1:0] o_dll_lane_enable,
    output logic                             o_dll_sweep_start,
    input  logic                             i_dll_sweep_done,
    input  phy_mask_t      [NUM_MODULES-1:0] i_dll_lane_pass,
    output logic                             o_dll_track_en,
    input  logic                             i_dll_retrain_req,
    output logic                             o_align_search,
    output phy_mask_t      [NUM_MODULES-1:0] o_align_lane_enable,
    input  logic                             i_align_done,
    input  phy_mask_t      [NUM_MODULES-1:0] i_align_lane_ok,
    output logic                             o_map_load,
    output phy_mask_t      [NUM_MODULES-1:0] o_map_tx_good,
    output phy_mask_t      [NUM_MODULES-1:0] o_map_rx_good,
    input  logic                             i_fec_request,
    output logic                             o_map_tx_fec_request,
    output logic                             o_map_rx_fec_request,
    input  logic                             i_map_tx_ok,
    input  logic                             i_map_rx_ok,
    input  logic                             i_map_tx_half,
    input  logic                             i_map_rx_half,
    // One-module builds never read these three
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [NUM_MODULES-1:0] i_map_tx_modules,
    input  logic           [NUM_MODULES-1:0] i_map_rx_modules,
    input  logic                             i_rx_modules_in_range,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             o_map_tx_modules_in_range,
    output tx_pattern_e                      o_tx_pattern,
    input  logic                             i_rx_framed,
    input  logic                             i_rx_lost_lock,
    input  logic                             i_rx_crc_burst,
    input  logic                             i_rp_timeout_burst,
    output logic                             o_rp_replay_all,
    output logic                             o_pool_load,
    output pool_vec_t                        o_partner_pool,
    output ltsm_state_e                      o_state,
    output logic                             o_link_active,
    output logic                             o_link_up,
    output logic                             o_link_clear,
    output logic                             o_evt_link_up,
    output logic                             o_evt_link_down,
    output logic                             o_evt_retrain,
    output logic                             o_evt_train_fail,
    output logic                             o_evt_lane_fail,
    output retrain_cause_e                   o_retrain_cause,
    input  logic                             i_sel_enable,
    output logic                             o_sel_mode,
    input  logic                             i_dll_retrain_move,
    input  logic                             i_rx_release_busy,
    input  logic                             i_pm_enable,
    input  pm_exit_t                         i_pm_exit_blocks,
    input  logic                             i_pm_retrain,
    output logic                             o_pm_partner_support,
    output pm_exit_t                         o_pm_partner_blocks
);

  import hsd_ltsm_pkg::*;

  // ==========================================================================
  // Connections
  // ==========================================================================

  typedef phy_mask_t [NUM_MODULES-1:0] lane_set_t;

  // Report requests of the state machine
  logic                           post;
  logic                           post_load;
  report_data_t                   post_data;
  logic                           resend;
  logic                           step;
  tcode_t                         step_code;
  logic                           step_ready;
  report_data_t                   step_data;
  logic                           down;
  logic                           restart;
  logic                           restart_hello;

  // Report and handshake status
  tcode_t                         code;
  logic                           report_idle;
  logic                           step_done;
  logic                           own_sel_enable;
  logic                           own_fec_request;
  logic                           hello_new;
  logic                           hello_fresh;
  logic                           hello_resend;
  logic                           hello_done;
  logic                           partner_prbs;
  logic                           partner_retrain;
  lane_set_t                      partner_good;
  logic                           partner_apart;
  logic                           partner_fec;
  param_t                         partner_param;
  pm_param_t                      partner_pm;

  // Lane sets
  logic                           clock_check;
  logic                           clock_load;
  logic                           pass_load;
  logic                           good_load;
  logic                           request_load;
  logic                           width_load;
  logic                           stable;
  lane_set_t                      found;
  lane_set_t                      clk_set;
  lane_set_t                      passed;
  lane_set_t                      rx_good;
  logic                           fec_request;
  logic                           tx_half;
  logic                           rx_half;
  logic         [NUM_MODULES-1:0] tx_modules;
  logic         [NUM_MODULES-1:0] rx_modules;
  ltsm_state_e                    state;
  logic                           link_up;

  // ==========================================================================
  // State machine
  // ==========================================================================

  hsd_ltsm_ctrl #(
      .HOLD_OFF_CYCLES(HOLD_OFF_CYCLES),
      .HELLO_TIMEOUT  (HELLO_TIMEOUT),
      .SWEEP_TIMEOUT  (SWEEP_TIMEOUT),
      .STEP_TIMEOUT   (STEP_TIMEOUT),
      .FRAME_TIMEOUT  (FRAME_TIMEOUT),
      .NUM_MODULES    (NUM_MODULES)
  ) u_ctrl (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_train_enable       (i_train_enable),
      .i_sw_retrain         (i_sw_retrain),
      .i_retrain_limit      (i_retrain_limit),
      .i_treq_fail          (i_treq_fail),
      .i_rreq_fail          (i_rreq_fail),
      .o_dll_sweep_start    (o_dll_sweep_start),
      .i_dll_sweep_done     (i_dll_sweep_done),
      .i_dll_lane_pass      (i_dll_lane_pass),
      .o_dll_track_en       (o_dll_track_en),
      .i_dll_retrain_req    (i_dll_retrain_req),
      .i_dll_retrain_move   (i_dll_retrain_move),
      .o_align_search       (o_align_search),
      .i_align_done         (i_align_done),
      .o_map_load           (o_map_load),
      .i_fec_request        (i_fec_request),
      .i_map_tx_ok          (i_map_tx_ok),
      .i_map_rx_ok          (i_map_rx_ok),
      .i_map_tx_half        (i_map_tx_half),
      .i_map_rx_half        (i_map_rx_half),
      .i_map_tx_modules     (i_map_tx_modules),
      .i_map_rx_modules     (i_map_rx_modules),
      .i_rx_modules_in_range(i_rx_modules_in_range),
      .o_tx_pattern         (o_tx_pattern),
      .i_rx_framed          (i_rx_framed),
      .i_rx_lost_lock       (i_rx_lost_lock),
      .i_rx_crc_burst       (i_rx_crc_burst),
      .i_rp_timeout_burst   (i_rp_timeout_burst),
      .o_rp_replay_all      (o_rp_replay_all),
      .o_pool_load          (o_pool_load),
      .o_partner_pool       (o_partner_pool),
      .o_state              (state),
      .o_link_active        (o_link_active),
      .o_link_up            (link_up),
      .o_link_clear         (o_link_clear),
      .o_evt_link_up        (o_evt_link_up),
      .o_evt_link_down      (o_evt_link_down),
      .o_evt_retrain        (o_evt_retrain),
      .o_evt_train_fail     (o_evt_train_fail),
      .o_evt_lane_fail      (o_evt_lane_fail),
      .o_retrain_cause      (o_retrain_cause),
      .i_sel_enable         (i_sel_enable),
      .o_sel_mode           (o_sel_mode),
      .i_rx_release_busy    (i_rx_release_busy),
      .i_pm_retrain         (i_pm_retrain),
      .o_post               (post),
      .o_post_load          (post_load),
      .o_post_data          (post_data),
      .o_resend             (resend),
      .o_step               (step),
      .o_step_code          (step_code),
      .o_step_ready         (step_ready),
      .o_step_data          (step_data),
      .o_down               (down),
      .o_restart            (restart),
      .o_restart_hello      (restart_hello),
      .i_report_idle        (report_idle),
      .i_step_done          (step_done),
      .i_own_sel_enable     (own_sel_enable),
      .i_hello_new          (hello_new),
      .i_hello_fresh        (hello_fresh),
      .i_hello_resend       (hello_resend),
      .i_hello_done         (hello_done),
      .i_partner_prbs       (partner_prbs),
      .i_partner_retrain    (partner_retrain),
      .i_partner_good       (partner_good),
      .i_partner_param      (partner_param),
      .o_clock_check        (clock_check),
      .o_clock_load         (clock_load),
      .o_pass_load          (pass_load),
      .o_good_load          (good_load),
      .o_request_load       (request_load),
      .o_width_load         (width_load),
      .i_stable             (stable),
      .i_found              (found),
      .i_clk_set            (clk_set),
      .i_rx_good            (rx_good),
      .i_tx_half            (tx_half),
      .i_rx_half            (rx_half),
      .i_tx_modules         (tx_modules),
      .i_rx_modules         (rx_modules)
  );

  // ==========================================================================
  // Reports over the sideband
  // ==========================================================================

  hsd_ltsm_report #(
      .NUM_MODULES(NUM_MODULES)
  ) u_report (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_treq_valid      (o_treq_valid),
      .o_treq_payload    (o_treq_payload),
      .i_treq_ready      (i_treq_ready),
      .i_trsp_valid      (i_trsp_valid),
      .i_trsp_payload    (i_trsp_payload),
      .i_tind_valid      (i_tind_valid),
      .i_tind_payload    (i_tind_payload),
      .i_tind_hello      (i_tind_hello),
      .o_tind_rsp_valid  (o_tind_rsp_valid),
      .o_tind_rsp_payload(o_tind_rsp_payload),
      .i_state           (state),
      .i_link_up         (link_up),
      .i_pm_enable       (i_pm_enable),
      .i_pm_exit_blocks  (i_pm_exit_blocks),
      .i_post            (post),
      .i_post_load       (post_load),
      .i_post_data       (post_data),
      .i_resend          (resend),
      .i_step            (step),
      .i_step_code       (step_code),
      .i_step_ready      (step_ready),
      .i_step_data       (step_data),
      .i_down            (down),
      .i_restart         (restart),
      .i_restart_hello   (restart_hello),
      .o_code            (code),
      .o_report_idle     (report_idle),
      .o_step_done       (step_done),
      .o_own_sel_enable  (own_sel_enable),
      .o_own_fec_request (own_fec_request),
      .o_hello_new       (hello_new),
      .o_hello_fresh     (hello_fresh),
      .o_hello_resend    (hello_resend),
      .o_hello_done      (hello_done),
      .o_partner_prbs    (partner_prbs),
      .o_partner_retrain (partner_retrain),
      .o_partner_good    (partner_good),
      .o_partner_apart   (partner_apart),
      .o_partner_fec     (partner_fec),
      .o_partner_param   (partner_param),
      .o_partner_pm      (partner_pm)
  );

  // ==========================================================================
  // Lane sets and widths
  // ==========================================================================

  hsd_ltsm_lanes #(
      .STABLE_CYCLES(STABLE_CYCLES),
      .NUM_MODULES  (NUM_MODULES)
  ) u_lanes (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_phy_clk_good  (i_phy_clk_good),
      .i_phy_rx_valid  (i_phy_rx_valid),
      .i_clock_check   (clock_check),
      .i_clock_load    (clock_load),
      .i_pass_load     (pass_load),
      .i_dll_lane_pass (i_dll_lane_pass),
      .i_good_load     (good_load),
      .i_align_lane_ok (i_align_lane_ok),
      .i_request_load  (request_load),
      .i_fec_request   (i_fec_request),
      .i_width_load    (width_load),
      .i_map_tx_half   (i_map_tx_half),
      .i_map_rx_half   (i_map_rx_half),
      .i_map_tx_modules(i_map_tx_modules),
      .i_map_rx_modules(i_map_rx_modules),
      .o_stable        (stable),
      .o_found         (found),
      .o_clk_set       (clk_set),
      .o_passed        (passed),
      .o_rx_good       (rx_good),
      .o_fec_request   (fec_request),
      .o_tx_half       (tx_half),
      .o_rx_half       (rx_half),
      .o_tx_modules    (tx_modules),
      .o_rx_modules    (rx_modules)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_dll_lane_enable         = clk_set;
  assign o_align_lane_enable       = clk_set & passed;
  assign o_map_tx_good             = partner_good;
  assign o_map_rx_good             = rx_good;
  assign o_map_tx_fec_request      = partner_fec;
  assign o_map_rx_fec_request      = fec_request;
  assign o_map_tx_modules_in_range = !partner_apart;
  assign o_state                   = state;
  assign o_link_up                 = link_up;
  assign o_pm_partner_support      = partner_pm.support;
  assign o_pm_partner_blocks       = partner_pm.exit_blocks;

  // verilog_format: off
`ifndef SYNTHESIS
  a_fec_reported: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (code == TC_REPAIR) |-> (own_fec_request == fec_request))
    else $error("hsd_ltsm: map request differs from the REPAIR report");
  a_partner_pm_down: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $fell(link_up) |-> (partner_pm == '0))
    else $error("hsd_ltsm: partner idle parameters kept over a link-down");

  // Bonded fields of the own reports
  localparam int unsigned APART_BIT = TCODE_W + BOND_APART_BIT;
  localparam int unsigned LANES_LSB = TCODE_W + BOND_LANES_LSB;

  pool_codes_t report_pools;

  assign report_pools = o_treq_payload[TCODE_W+:$bits(pool_codes_t)];

  if (NUM_MODULES == 1) begin : g_single_checks
    logic lane_report;

    assign lane_report = (code == TC_CLOCK) || (code == TC_SWEEP) || (code == TC_REPAIR);

    a_lanes_zero: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_treq_valid && lane_report |-> (o_treq_payload[APART_BIT:LANES_LSB] == '0))
      else $error("hsd_ltsm: bonded lane field set in a single-module report");
    a_modules_zero: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_treq_valid && (code == TC_PARAM)
        |-> (tx_modules_of(report_pools) == MODULES_FIRST)
         && (rx_modules_of(report_pools) == MODULES_FIRST))
      else $error("hsd_ltsm: modules set in a single-module PARAM report");
  end else begin : g_bonded_checks
    a_apart_in_repair: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_treq_valid && ((code == TC_CLOCK) || (code == TC_SWEEP)) |-> !o_treq_payload[APART_BIT])
      else $error("hsd_ltsm: apart flag set outside a REPAIR report");
    a_modules_code: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_treq_valid && (code == TC_PARAM)
        |-> (tx_modules_of(report_pools) <= MODULES_BOTH)
         && (rx_modules_of(report_pools) <= MODULES_BOTH))
      else $error("hsd_ltsm: modules code 3 in a PARAM report");
  end
`endif
  // verilog_format: on

endmodule
