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
    parameter int unsigned FRAME_TIMEOUT   = 65536
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_train_enable,
    input  logic                 i_sw_retrain,
    input  logic           [3:0] i_retrain_limit,
    input  phy_mask_t            i_phy_clk_good,
    input  phy_mask_t            i_phy_rx_valid,
    output logic                 o_treq_valid,
    output sb_payload_t          o_treq_payload,
    input  logic                 i_treq_ready,
    input  logic                 i_trsp_valid,
    input  sb_payload_t          i_trsp_payload,
    input  logic                 i_treq_fail,
    input  logic                 i_tind_valid,
    input  sb_payload_t          i_tind_payload,
    input  logic                 i_tind_hello,
    output logic                 o_tind_rsp_valid,
    output sb_payload_t          o_tind_rsp_payload,
    input  logic                 i_rreq_fail,
    output phy_mask_t            o_dll_lane_enable,
    output logic                 o_dll_sweep_start,
    input  logic                 i_dll_sweep_done,
    input  phy_mask_t            i_dll_lane_pass,
    output logic                 o_dll_track_en,
    input  logic                 i_dll_retrain_req,
    output logic                 o_align_search,
    output phy_mask_t            o_align_lane_enable,
    input  logic                 i_align_done,
    input  phy_mask_t            i_align_lane_ok,
    output logic                 o_map_load,
    output phy_mask_t            o_map_tx_good,
    output phy_mask_t            o_map_rx_good,
    input  logic                 i_fec_request,
    output logic                 o_map_tx_fec_request,
    output logic                 o_map_rx_fec_request,
    input  logic                 i_map_tx_ok,
    input  logic                 i_map_rx_ok,
    input  logic                 i_map_tx_half,
    input  logic                 i_map_rx_half,
    output tx_pattern_e          o_tx_pattern,
    input  logic                 i_rx_framed,
    input  logic                 i_rx_lost_lock,
    input  logic                 i_rx_crc_burst,
    input  logic                 i_rp_timeout_burst,
    output logic                 o_rp_replay_all,
    output logic                 o_pool_load,
    output pool_vec_t            o_partner_pool,
    output ltsm_state_e          o_state,
    output logic                 o_link_active,
    output logic                 o_link_up,
    output logic                 o_link_clear,
    output logic                 o_evt_link_up,
    output logic                 o_evt_link_down,
    output logic                 o_evt_retrain,
    output logic                 o_evt_train_fail,
    output logic                 o_evt_lane_fail,
    output retrain_cause_e       o_retrain_cause,
    input  logic                 i_sel_enable,
    output logic                 o_sel_mode,
    input  logic                 i_dll_retrain_move,
    input  logic                 i_rx_release_busy,
    input  logic                 i_pm_enable,
    input  pm_exit_t             i_pm_exit_blocks,
    input  logic                 i_pm_retrain,
    output logic                 o_pm_partner_support,
    output pm_exit_t             o_pm_partner_blocks
);

  // ==========================================================================
  // Training codes and report layouts
  // ==========================================================================

  localparam int unsigned TCODE_W = 4;
  localparam int unsigned NUM_CODE = 8;
  localparam int unsigned DATA_W = SB_PAYLOAD_W - TCODE_W;

  localparam logic [TCODE_W-1:0] TC_HELLO = SB_TCODE_HELLO;
  localparam logic [TCODE_W-1:0] TC_CLOCK = 4'd1;
  localparam logic [TCODE_W-1:0] TC_PRBS = 4'd2;
  localparam logic [TCODE_W-1:0] TC_SWEEP = 4'd3;
  localparam logic [TCODE_W-1:0] TC_ALIGN = 4'd4;
  localparam logic [TCODE_W-1:0] TC_REPAIR = 4'd5;
  localparam logic [TCODE_W-1:0] TC_PARAM = 4'd6;
  localparam logic [TCODE_W-1:0] TC_RETRAIN = 4'd7;

  localparam int unsigned SESSION_W = 8;
  // Release of a full reorder buffer, one chunk per cycle, and its two stages
  localparam int unsigned CLEAR_HOLD_MAX = REORDER_FLITS * BEATS_PER_FLIT + 2;
  localparam int unsigned CLEAR_HOLD_W = $clog2(CLEAR_HOLD_MAX + 1);

  // Hello report, payload bits 21:4
  typedef struct packed {
    logic [SESSION_W-1:0] echo;
    logic                 echo_valid;
    logic [SESSION_W-1:0] session;
    logic                 fresh;
  } hello_t;

  localparam int unsigned HELLO_W = $bits(hello_t);

  // Repair report, payload bits 22:4
  typedef struct packed {
    logic      fec_request;
    phy_mask_t good;
  } repair_t;

  localparam int unsigned REPAIR_W = $bits(repair_t);
  localparam int unsigned REPAIR_FEC_BIT = TCODE_W + REPAIR_W - 1;

  localparam int unsigned UNIT_SH = $clog2(POOL_UNIT);

  typedef logic [NUM_CLASSES-1:0][POOL_CODE_W-1:0] pool_codes_t;

  function automatic pool_codes_t own_pools();
    pool_codes_t codes;
    pool_vec_t   slots;
    slots = default_pools();
    for (int c = 0; c < NUM_CLASSES; c++) codes[c] = POOL_CODE_W'(slots[c] >> UNIT_SH);
    return codes;
  endfunction

  localparam pool_codes_t OWN_POOLS = own_pools();

  // Parameter report, payload bits 55:4
  typedef struct packed {
    logic        sel_enable;
    logic        rx_half;
    logic        tx_half;
    pool_codes_t pools;
  } param_t;

  localparam int unsigned PARAM_W = $bits(param_t);

  // Idle parameters of a PARAM response, payload bits 12:8
  typedef struct packed {
    pm_exit_t exit_blocks;
    logic     support;
  } pm_param_t;

  localparam int unsigned RSP_STATE_W = 4;
  localparam int unsigned RSP_PM_LSB = TCODE_W + RSP_STATE_W;
  localparam int unsigned PM_PARAM_W = $bits(pm_param_t);

  // ==========================================================================
  // State
  // ==========================================================================

  // Phases within DLL training and lane repair
  typedef enum logic [1:0] {
    PH_EXCHANGE = 2'd0,
    PH_WORK     = 2'd1,
    PH_RESULT   = 2'd2
  } phase_e;

  localparam int unsigned TIMER_W = 17;
  localparam int unsigned STABLE_W = $clog2(STABLE_CYCLES + 1);

  typedef logic [TIMER_W-1:0] timer_t;

  ltsm_state_e                    state_r;
  ltsm_state_e                    state_nxt;
  timer_t                         timer_r;
  timer_t                         timer_nxt;
  phase_e                         phase_r;
  phase_e                         phase_nxt;

  // Own report of the current step
  logic           [  TCODE_W-1:0] code_r;
  logic           [  TCODE_W-1:0] code_nxt;
  logic           [   DATA_W-1:0] data_r;
  logic           [   DATA_W-1:0] data_nxt;
  logic                           pend_r;
  logic                           pend_nxt;
  logic                           sent_r;
  logic                           sent_nxt;
  logic                           acked_r;
  logic                           acked_nxt;

  // Partner reports
  logic           [ NUM_CODE-1:0] rcvd_r;
  logic           [ NUM_CODE-1:0] rcvd_nxt;
  phy_mask_t                      partner_good_r;
  phy_mask_t                      partner_good_nxt;
  logic                           partner_fec_r;
  logic                           partner_fec_nxt;
  param_t                         partner_param_r;
  param_t                         partner_param_nxt;
  pm_param_t                      partner_pm_r;
  pm_param_t                      partner_pm_nxt;

  // Hello handshake
  logic           [SESSION_W-1:0] session_r;
  logic           [SESSION_W-1:0] session_nxt;
  hello_t                         last_hello_r;
  hello_t                         last_hello_nxt;
  logic                           heard_r;
  logic                           heard_nxt;
  logic           [  SESSION_W:0] sent_echo_r;
  logic           [  SESSION_W:0] sent_echo_nxt;

  // Lane sets and training results
  phy_mask_t                      found_r;
  phy_mask_t                      found_prev_r;
  logic           [ STABLE_W-1:0] stable_r;
  phy_mask_t                      clk_set_r;
  phy_mask_t                      clk_set_nxt;
  phy_mask_t                      pass_r;
  phy_mask_t                      pass_nxt;
  phy_mask_t                      rx_good_r;
  phy_mask_t                      rx_good_nxt;
  logic                           fec_request_r;
  logic                           fec_request_nxt;
  logic                           armed_r;
  logic                           armed_nxt;
  logic                           tx_half_r;
  logic                           tx_half_nxt;
  logic                           rx_half_r;
  logic                           rx_half_nxt;

  // Link state
  logic                           link_up_r;
  logic                           link_up_nxt;
  logic           [          3:0] fails_r;
  logic           [          3:0] fails_nxt;
  pool_vec_t                      pool_r;
  pool_vec_t                      pool_nxt;
  logic                           sel_mode_r;
  logic                           sel_mode_nxt;

  // One-cycle outputs
  logic                           sweep_start_nxt;
  logic                           align_search_nxt;
  logic                           map_load_nxt;
  logic                           pool_load_nxt;
  logic                           replay_all_nxt;
  logic                           link_clear_nxt;
  logic                           evt_link_up_nxt;
  logic                           evt_link_down_nxt;
  logic                           evt_retrain_nxt;
  logic                           evt_train_fail_nxt;

  logic                           sweep_start_r;
  logic                           align_search_r;
  logic                           map_load_r;
  logic                           pool_load_r;
  logic                           replay_all_r;
  logic                           link_clear_r;
  logic                           clear_wait_r;
  logic                           clear_pend;
  logic                           evt_link_up_r;
  logic                           evt_link_down_r;
  logic                           evt_retrain_r;
  logic                           evt_train_fail_r;
  logic                           evt_lane_fail_r;
  retrain_cause_e                 retrain_cause_r;
  retrain_cause_e                 retrain_cause;
  tx_pattern_e                    pattern_r;
  logic                           link_active_r;
  logic                           tind_rsp_valid_r;
  sb_payload_t                    tind_rsp_payload_r;
  sb_payload_t                    tind_rsp_payload;
  pm_param_t                      own_pm;

  // ==========================================================================
  // Decoded inputs
  // ==========================================================================

  logic           [  TCODE_W-1:0] tind_code;
  hello_t                         tind_hello_info;
  repair_t                        own_repair;
  logic                           hello_in;
  logic                           hello_new;
  logic                           report_in;
  logic                           partner_echo_ok;
  logic           [  SESSION_W:0] partner_id;
  hello_t                         own_hello;
  logic                           step_done;
  logic                           handshake;
  logic                           timed_out;
  logic                           no_framing;
  logic                           retrain_trigger;
  logic                           param_ok;
  logic                           own_sel_enable;
  timer_t                         state_limit;
  logic                           stable;

  // Answer state fields are informational
  logic                           unused_payload;
  assign unused_payload = ^i_trsp_payload[SB_PAYLOAD_W-1:TCODE_W];

  assign tind_code = i_tind_payload[TCODE_W-1:0];
  assign tind_hello_info = i_tind_payload[TCODE_W+:HELLO_W];
  assign hello_in = i_tind_valid && i_tind_hello;
  assign hello_new = hello_in && (!heard_r || (tind_hello_info != last_hello_r));
  assign report_in = i_tind_valid && !i_tind_hello;

  assign partner_id = {heard_r, last_hello_r.session};
  assign partner_echo_ok = heard_r && last_hello_r.echo_valid && (last_hello_r.echo == session_r);

  assign own_hello.fresh = !link_up_r;
  assign own_hello.session = session_r;
  assign own_hello.echo_valid = heard_r;
  assign own_hello.echo = last_hello_r.session;

  assign own_repair.fec_request = i_fec_request;
  assign own_repair.good = rx_good_r;

  assign handshake = o_treq_valid && i_treq_ready;
  assign step_done = acked_r && rcvd_r[code_r[2:0]];
  assign stable = (int'(stable_r) == STABLE_CYCLES) && (found_r != '0);

  always_comb begin
    unique case (state_r)
      LT_SB_HELLO:  state_limit = timer_t'(HELLO_TIMEOUT - 1);
      LT_DLL_TRAIN: state_limit = timer_t'(SWEEP_TIMEOUT - 1);
      LT_ACTIVE:    state_limit = timer_t'(FRAME_TIMEOUT - 1);
      default:      state_limit = timer_t'(STEP_TIMEOUT - 1);
    endcase
  end

  assign timed_out = (state_r != LT_RESET) && (state_r != LT_ACTIVE) && (timer_r == state_limit);

  // The receiver must frame on a marker soon after the link becomes active
  assign no_framing = !i_rx_framed && (timer_r == state_limit);

  assign retrain_trigger = i_rx_crc_burst || i_rx_lost_lock || i_dll_retrain_req
                        || i_rp_timeout_burst || i_sw_retrain || rcvd_r[TC_RETRAIN[2:0]]
                        || no_framing || i_pm_retrain;

  // Cause of a retrain that starts in this cycle
  always_comb begin
    if (i_rx_crc_burst) retrain_cause = RC_CRC_BURST;
    else if (i_rx_lost_lock) retrain_cause = RC_LOST_LOCK;
    else if (i_dll_retrain_req) retrain_cause = i_dll_retrain_move ? RC_MOVE_FAIL : RC_EYE_EDGE;
    else if (i_rp_timeout_burst) retrain_cause = RC_REPLAY_TIMEOUT;
    else if (no_framing) retrain_cause = RC_NO_FRAMING;
    else if (i_pm_retrain) retrain_cause = RC_IDLE_EXIT;
    else if (i_sw_retrain) retrain_cause = RC_SOFTWARE;
    else retrain_cause = RC_PARTNER;
  end

  // Enable bit of the own parameter report, the top field of param_t
  assign own_sel_enable = data_r[PARAM_W-1];

  assign param_ok = (partner_param_r.tx_half == rx_half_r)
                 && (partner_param_r.rx_half == tx_half_r)
                 && (!link_up_r || (partner_param_r.pools == OWN_POOLS));

  // ==========================================================================
  // Clock check: lanes found must hold still
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r      <= '0;
      found_prev_r <= '0;
      stable_r     <= '0;
    end else begin
      found_r      <= i_phy_clk_good & i_phy_rx_valid;
      found_prev_r <= found_r;
      if ((state_r != LT_CLK_CHECK) || (found_r != found_prev_r)) stable_r <= '0;
      else if (int'(stable_r) != STABLE_CYCLES) stable_r <= stable_r + 1'b1;
    end
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  // Transition requests, applied at the end of the block
  logic                      enter_req;
  ltsm_state_e               enter_state;
  logic                      step_req;
  logic        [TCODE_W-1:0] step_code;
  logic                      step_ready;
  logic        [ DATA_W-1:0] step_data;
  logic                      restart_req;
  ltsm_state_e               restart_state;
  logic                      fail_req;
  logic                      down_req;

  always_comb begin
    enter_req          = 1'b0;
    enter_state        = state_r;
    step_req           = 1'b0;
    step_code          = code_r;
    step_ready         = 1'b0;
    step_data          = '0;
    restart_req        = 1'b0;
    restart_state      = LT_RESET;
    fail_req           = 1'b0;
    down_req           = 1'b0;
    state_nxt          = state_r;
    timer_nxt          = (timer_r == '1) ? timer_r : timer_r + 1'b1;
    phase_nxt          = phase_r;
    code_nxt           = code_r;
    data_nxt           = data_r;
    pend_nxt           = pend_r;
    sent_nxt           = sent_r;
    acked_nxt          = acked_r;
    rcvd_nxt           = rcvd_r;
    partner_good_nxt   = partner_good_r;
    partner_fec_nxt    = partner_fec_r;
    partner_param_nxt  = partner_param_r;
    partner_pm_nxt     = partner_pm_r;
    session_nxt        = session_r;
    last_hello_nxt     = last_hello_r;
    heard_nxt          = heard_r;
    sent_echo_nxt      = sent_echo_r;
    clk_set_nxt        = clk_set_r;
    pass_nxt           = pass_r;
    rx_good_nxt        = rx_good_r;
    fec_request_nxt    = fec_request_r;
    armed_nxt          = armed_r;
    tx_half_nxt        = tx_half_r;
    rx_half_nxt        = rx_half_r;
    link_up_nxt        = link_up_r;
    fails_nxt          = fails_r;
    pool_nxt           = pool_r;
    sel_mode_nxt       = sel_mode_r;
    sweep_start_nxt    = 1'b0;
    align_search_nxt   = 1'b0;
    map_load_nxt       = 1'b0;
    pool_load_nxt      = 1'b0;
    replay_all_nxt     = 1'b0;
    link_clear_nxt     = 1'b0;
    evt_link_up_nxt    = 1'b0;
    evt_link_down_nxt  = 1'b0;
    evt_retrain_nxt    = 1'b0;
    evt_train_fail_nxt = 1'b0;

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
      if (tind_code == TC_REPAIR) partner_good_nxt = i_tind_payload[TCODE_W+:NUM_PHY_LANES];
      if (tind_code == TC_REPAIR) partner_fec_nxt = i_tind_payload[REPAIR_FEC_BIT];
      if (tind_code == TC_PARAM) partner_param_nxt = i_tind_payload[TCODE_W+:PARAM_W];
    end

    // A new hello starts a new epoch, so reports heard before it are stale
    if (hello_in) begin
      last_hello_nxt = tind_hello_info;
      heard_nxt      = 1'b1;
    end
    if (hello_new) rcvd_nxt = '0;

    // ------------------------------------------------------------------------
    // Link-down, failure and restart
    // ------------------------------------------------------------------------
    if (link_up_r && ((hello_in && tind_hello_info.fresh) || i_treq_fail || i_rreq_fail)) begin
      down_req      = 1'b1;
      restart_req   = 1'b1;
      restart_state = LT_RESET;
    end else if (timed_out || (i_treq_fail && (state_r != LT_RESET))) begin
      fail_req = 1'b1;
    end else if (hello_new && (state_r != LT_RESET) && (state_r != LT_SB_HELLO)) begin
      restart_req   = 1'b1;
      restart_state = LT_SB_HELLO;
    end else begin
      unique case (state_r)

        // Hold-off
        LT_RESET: begin
          if (!i_train_enable) begin
            timer_nxt = '0;
          end else if (int'(timer_r) >= HOLD_OFF_CYCLES - 1) begin
            restart_req   = 1'b1;
            restart_state = LT_SB_HELLO;
          end
        end

        // Own hello must carry the partner's latest session, and the
        // partner's hello must carry ours.
        LT_SB_HELLO: begin
          if (acked_r && (sent_echo_r != partner_id)) begin
            pend_nxt  = 1'b1;
            sent_nxt  = 1'b0;
            acked_nxt = 1'b0;
          end else if (acked_r && partner_echo_ok && !hello_in) begin
            enter_req   = 1'b1;
            enter_state = LT_CLK_CHECK;
            step_req    = 1'b1;
            step_code   = TC_CLOCK;
          end
        end

        LT_CLK_CHECK: begin
          if (step_done) begin
            enter_req   = 1'b1;
            enter_state = LT_DLL_TRAIN;
            step_req    = 1'b1;
            step_code   = TC_PRBS;
            step_ready  = 1'b1;
          end else if (!pend_r && !sent_r && stable) begin
            clk_set_nxt = found_r;
            pend_nxt    = 1'b1;
            data_nxt    = DATA_W'(found_r);
          end
        end

        // PRBS exchange, sweep, pass-set exchange
        LT_DLL_TRAIN: begin
          unique case (phase_r)
            PH_EXCHANGE: begin
              if (step_done) begin
                sweep_start_nxt = 1'b1;
                armed_nxt       = 1'b0;
                phase_nxt       = PH_WORK;
                step_req        = 1'b1;
                step_code       = TC_SWEEP;
              end
            end
            PH_WORK: begin
              if (!i_dll_sweep_done) armed_nxt = 1'b1;
              if (armed_r && i_dll_sweep_done) begin
                pass_nxt  = i_dll_lane_pass & clk_set_r;
                pend_nxt  = 1'b1;
                data_nxt  = DATA_W'(i_dll_lane_pass & clk_set_r);
                phase_nxt = PH_RESULT;
              end
            end
            default: begin
              if (step_done) begin
                enter_req        = 1'b1;
                enter_state      = LT_ALIGN;
                align_search_nxt = 1'b1;
                armed_nxt        = 1'b0;
                step_req         = 1'b1;
                step_code        = TC_ALIGN;
              end
            end
          endcase
        end

        LT_ALIGN: begin
          if (step_done) begin
            enter_req       = 1'b1;
            enter_state     = LT_REPAIR;
            step_req        = 1'b1;
            step_code       = TC_REPAIR;
            step_ready      = 1'b1;
            step_data       = DATA_W'(own_repair);
            fec_request_nxt = i_fec_request;
          end else if (!pend_r && !sent_r) begin
            if (!i_align_done) armed_nxt = 1'b1;
            if (armed_r && i_align_done) begin
              rx_good_nxt = clk_set_r & pass_r & i_align_lane_ok;
              pend_nxt    = 1'b1;
            end
          end
        end

        // Report exchange, then map load and check
        LT_REPAIR: begin
          unique case (phase_r)
            PH_EXCHANGE: begin
              if (step_done) begin
                map_load_nxt = 1'b1;
                phase_nxt    = PH_WORK;
              end
            end
            PH_WORK: phase_nxt = PH_RESULT;
            default: begin
              if (i_map_tx_ok && i_map_rx_ok) begin
                tx_half_nxt = i_map_tx_half;
                rx_half_nxt = i_map_rx_half;
                enter_req   = 1'b1;
                enter_state = LT_PARAM;
                step_req    = 1'b1;
                step_code   = TC_PARAM;
                step_ready  = 1'b1;
                step_data   = DATA_W'({i_sel_enable, i_map_rx_half, i_map_tx_half, OWN_POOLS});
              end else begin
                fail_req = 1'b1;
              end
            end
          endcase
        end

        LT_PARAM: begin
          if (step_done && param_ok) begin
            enter_req       = 1'b1;
            enter_state     = LT_ACTIVE;
            step_req        = 1'b1;
            step_code       = TC_RETRAIN;
            evt_link_up_nxt = 1'b1;
            fails_nxt       = '0;
            sel_mode_nxt    = partner_param_r.sel_enable && own_sel_enable;
            if (link_up_r) begin
              replay_all_nxt = 1'b1;
            end else begin
              link_up_nxt   = 1'b1;
              pool_load_nxt = 1'b1;
              for (int c = 0; c < NUM_CLASSES; c++) begin
                pool_nxt[c] = CRED_CNT_W'(partner_param_r.pools[c]) << UNIT_SH;
              end
            end
          end else if (step_done) begin
            fail_req = 1'b1;
          end
        end

        LT_ACTIVE: begin
          if (retrain_trigger) begin
            enter_req       = 1'b1;
            enter_state     = LT_RETRAIN;
            evt_retrain_nxt = 1'b1;
            pend_nxt        = 1'b1;
            sent_nxt        = 1'b0;
            acked_nxt       = 1'b0;
          end
        end

        LT_RETRAIN: begin
          if (step_done) begin
            enter_req   = 1'b1;
            enter_state = LT_CLK_CHECK;
            step_req    = 1'b1;
            step_code   = TC_CLOCK;
          end
        end

        default: fail_req = 1'b1;
      endcase
    end

    // ------------------------------------------------------------------------
    // Apply the transition
    // ------------------------------------------------------------------------
    // The next step clears the partner flag of the step just done and loads
    // the own report, which waits in pend_r until it is ready.
    if (step_req) begin
      rcvd_nxt[code_r[2:0]] = 1'b0;
      code_nxt              = step_code;
      pend_nxt              = step_ready;
      sent_nxt              = 1'b0;
      acked_nxt             = 1'b0;
      data_nxt              = step_data;
    end

    if (enter_req) begin
      state_nxt = enter_state;
      timer_nxt = '0;
      phase_nxt = PH_EXCHANGE;
    end

    // A failure while the link is held counts toward the retrain limit
    if (fail_req) begin
      evt_train_fail_nxt = 1'b1;
      restart_req        = 1'b1;
      restart_state      = LT_RESET;
      if (link_up_r && ((fails_r + 1'b1) >= i_retrain_limit)) down_req = 1'b1;
      else if (link_up_r) fails_nxt = fails_r + 1'b1;
    end

    if (down_req) begin
      link_up_nxt       = 1'b0;
      sel_mode_nxt      = 1'b0;
      partner_pm_nxt    = '0;
      fails_nxt         = '0;
      link_clear_nxt    = 1'b1;
      evt_link_down_nxt = 1'b1;
    end

    if (restart_req) begin
      state_nxt = restart_state;
      timer_nxt = '0;
      phase_nxt = PH_EXCHANGE;
      code_nxt  = TC_HELLO;
      sent_nxt  = 1'b0;
      acked_nxt = 1'b0;
      pend_nxt  = (restart_state == LT_SB_HELLO);
      if (restart_state == LT_SB_HELLO) session_nxt = session_r + 1'b1;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= LT_RESET;
      timer_r         <= '0;
      phase_r         <= PH_EXCHANGE;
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
      clk_set_r       <= '0;
      pass_r          <= '0;
      rx_good_r       <= '0;
      fec_request_r   <= 1'b0;
      armed_r         <= 1'b0;
      tx_half_r       <= 1'b0;
      rx_half_r       <= 1'b0;
      link_up_r       <= 1'b0;
      fails_r         <= '0;
      pool_r          <= '0;
      sel_mode_r      <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      timer_r         <= timer_nxt;
      phase_r         <= phase_nxt;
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
      clk_set_r       <= clk_set_nxt;
      pass_r          <= pass_nxt;
      rx_good_r       <= rx_good_nxt;
      fec_request_r   <= fec_request_nxt;
      armed_r         <= armed_nxt;
      tx_half_r       <= tx_half_nxt;
      rx_half_r       <= rx_half_nxt;
      link_up_r       <= link_up_nxt;
      fails_r         <= fails_nxt;
      pool_r          <= pool_nxt;
      sel_mode_r      <= sel_mode_nxt;
    end
  end

  // A link-down clear waits while the receive side drains accepted flits
  assign clear_pend = link_clear_nxt || clear_wait_r;

  // Pulses and lane pattern
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_start_r    <= 1'b0;
      align_search_r   <= 1'b0;
      map_load_r       <= 1'b0;
      pool_load_r      <= 1'b0;
      replay_all_r     <= 1'b0;
      link_clear_r     <= 1'b0;
      clear_wait_r     <= 1'b0;
      evt_link_up_r    <= 1'b0;
      evt_link_down_r  <= 1'b0;
      evt_retrain_r    <= 1'b0;
      evt_train_fail_r <= 1'b0;
      evt_lane_fail_r  <= 1'b0;
      retrain_cause_r  <= RC_NONE;
      pattern_r        <= PAT_OFF;
      link_active_r    <= 1'b0;
    end else begin
      sweep_start_r    <= sweep_start_nxt;
      align_search_r   <= align_search_nxt;
      map_load_r       <= map_load_nxt;
      pool_load_r      <= pool_load_nxt;
      replay_all_r     <= replay_all_nxt;
      link_clear_r     <= clear_pend && !i_rx_release_busy;
      clear_wait_r     <= clear_pend && i_rx_release_busy;
      evt_link_up_r    <= evt_link_up_nxt;
      evt_link_down_r  <= evt_link_down_nxt;
      evt_retrain_r    <= evt_retrain_nxt;
      evt_train_fail_r <= evt_train_fail_nxt;
      // A lane of either direction left out of the map just loaded
      evt_lane_fail_r  <= map_load_r && ((partner_good_r != '1) || (rx_good_r != '1));
      if (evt_retrain_nxt) retrain_cause_r <= retrain_cause;
      link_active_r <= (state_nxt == LT_ACTIVE);
      // Null flits go on through the retrain state, because a partner that
      // has not yet heard the RETRAIN report still checks every flit.
      unique case (state_nxt)
        LT_DLL_TRAIN:                  pattern_r <= PAT_PRBS;
        LT_ALIGN, LT_REPAIR, LT_PARAM: pattern_r <= PAT_TBLOCK;
        LT_ACTIVE, LT_RETRAIN:         pattern_r <= PAT_FLIT;
        default:                       pattern_r <= PAT_OFF;
      endcase
    end
  end

  // Own idle parameters, exit length at least the minimum
  assign own_pm.support = i_pm_enable;
  assign own_pm.exit_blocks = (i_pm_exit_blocks < PM_EXIT_W'(PM_EXIT_MIN)) ? PM_EXIT_W'(PM_EXIT_MIN)
                                                                            : i_pm_exit_blocks;

  always_comb begin
    tind_rsp_payload = SB_PAYLOAD_W'({state_r, tind_code});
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

  assign o_dll_lane_enable = clk_set_r;
  assign o_dll_sweep_start = sweep_start_r;
  assign o_dll_track_en = link_active_r;
  assign o_align_search = align_search_r;
  assign o_align_lane_enable = clk_set_r & pass_r;
  assign o_map_load = map_load_r;
  assign o_map_tx_good = partner_good_r;
  assign o_map_rx_good = rx_good_r;
  assign o_map_tx_fec_request = partner_fec_r;
  assign o_map_rx_fec_request = fec_request_r;
  assign o_tx_pattern = pattern_r;
  assign o_rp_replay_all = replay_all_r;
  assign o_pool_load = pool_load_r;
  assign o_partner_pool = pool_r;
  assign o_state = state_r;
  assign o_link_active = link_active_r;
  assign o_link_up = link_up_r;
  assign o_link_clear = link_clear_r;
  assign o_evt_link_up = evt_link_up_r;
  assign o_evt_link_down = evt_link_down_r;
  assign o_evt_retrain = evt_retrain_r;
  assign o_evt_train_fail = evt_train_fail_r;
  assign o_evt_lane_fail = evt_lane_fail_r;
  assign o_retrain_cause = retrain_cause_r;
  assign o_sel_mode = sel_mode_r;
  assign o_pm_partner_support = partner_pm_r.support;
  assign o_pm_partner_blocks = partner_pm_r.exit_blocks;

  // verilog_format: off
`ifndef SYNTHESIS
  // Length of the current link clear hold
  logic [CLEAR_HOLD_W-1:0] clear_wait_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !clear_wait_r) clear_wait_cycles_r <= '0;
    else if (clear_wait_cycles_r != '1) clear_wait_cycles_r <= clear_wait_cycles_r + 1'b1;
  end

  a_active_is_up: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    link_active_r |-> link_up_r)
    else $error("hsd_ltsm: link active without link state");
  a_clear_drops_link: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    link_clear_r |-> !link_up_r && !link_active_r)
    else $error("hsd_ltsm: link clear while the link is up");
  a_ack_needs_sent: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    acked_r |-> sent_r)
    else $error("hsd_ltsm: report acknowledged before it was sent");
  a_pattern_active: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    link_active_r |-> (pattern_r == PAT_FLIT))
    else $error("hsd_ltsm: active without flit pattern");
  a_sweep_after_prbs: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    sweep_start_nxt |-> rcvd_r[TC_PRBS[2:0]])
    else $error("hsd_ltsm: sweep started before the partner sends PRBS");
  a_pool_load_once: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    pool_load_r |-> !$past(link_up_r))
    else $error("hsd_ltsm: pools reloaded while the link was held");
  a_clear_hold_bound: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    clear_wait_r |-> (clear_wait_cycles_r < CLEAR_HOLD_W'(CLEAR_HOLD_MAX)))
    else $error("hsd_ltsm: link clear held back over %0d cycles", CLEAR_HOLD_MAX);
  a_sel_needs_up: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    sel_mode_r |-> link_up_r)
    else $error("hsd_ltsm: selective mode without link state");
  a_one_request: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $onehot0({sweep_start_r, align_search_r, map_load_r}))
    else $error("hsd_ltsm: two unit requests in one cycle");
  a_fec_reported: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (code_r == TC_REPAIR) |-> (data_r[REPAIR_W-1] == fec_request_r))
    else $error("hsd_ltsm: map request differs from the REPAIR report");
  a_partner_pm_down: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $fell(link_up_r) |-> (partner_pm_r == '0))
    else $error("hsd_ltsm: partner idle parameters kept over a link-down");

  // Replay mode in effect
  cp_mode_selective: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    link_active_r && sel_mode_r);
  cp_mode_go_back_n: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    link_active_r && !sel_mode_r);
`endif
  // verilog_format: on

endmodule
