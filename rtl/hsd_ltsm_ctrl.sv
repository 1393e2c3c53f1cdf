// ============================================================================
// hsd_ltsm_ctrl.sv : training states, timers and link state
// ============================================================================

module hsd_ltsm_ctrl
  import hsd_pkg::*;
#(
    parameter int unsigned HOLD_OFF_CYCLES = 256,
    parameter int unsigned HELLO_TIMEOUT   = 65536,
    parameter int unsigned SWEEP_TIMEOUT   = 98304,
    parameter int unsigned STEP_TIMEOUT    = 65536,
    parameter int unsigned FRAME_TIMEOUT   = 65536,
    parameter int unsigned NUM_MODULES     = 1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_train_enable,
    input  logic                                         i_sw_retrain,
    input  logic                       [            3:0] i_retrain_limit,
    input  logic                                         i_treq_fail,
    input  logic                                         i_rreq_fail,
    output logic                                         o_dll_sweep_start,
    input  logic                                         i_dll_sweep_done,
    input  phy_mask_t                  [NUM_MODULES-1:0] i_dll_lane_pass,
    output logic                                         o_dll_track_en,
    input  logic                                         i_dll_retrain_req,
    input  logic                                         i_dll_retrain_move,
    output logic                                         o_align_search,
    input  logic                                         i_align_done,
    output logic                                         o_map_load,
    input  logic                                         i_fec_request,
    input  logic                                         i_map_tx_ok,
    input  logic                                         i_map_rx_ok,
    input  logic                                         i_map_tx_half,
    input  logic                                         i_map_rx_half,
    // One-module builds never read these three
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       [NUM_MODULES-1:0] i_map_tx_modules,
    input  logic                       [NUM_MODULES-1:0] i_map_rx_modules,
    input  logic                                         i_rx_modules_in_range,
    /* verilator lint_on UNUSEDSIGNAL */
    output tx_pattern_e                                  o_tx_pattern,
    input  logic                                         i_rx_framed,
    input  logic                                         i_rx_lost_lock,
    input  logic                                         i_rx_crc_burst,
    input  logic                                         i_rp_timeout_burst,
    output logic                                         o_rp_replay_all,
    output logic                                         o_pool_load,
    output pool_vec_t                                    o_partner_pool,
    output ltsm_state_e                                  o_state,
    output logic                                         o_link_active,
    output logic                                         o_link_up,
    output logic                                         o_link_clear,
    output logic                                         o_evt_link_up,
    output logic                                         o_evt_link_down,
    output logic                                         o_evt_retrain,
    output logic                                         o_evt_train_fail,
    output logic                                         o_evt_lane_fail,
    output retrain_cause_e                               o_retrain_cause,
    input  logic                                         i_sel_enable,
    output logic                                         o_sel_mode,
    input  logic                                         i_rx_release_busy,
    input  logic                                         i_pm_retrain,
    output logic                                         o_post,
    output logic                                         o_post_load,
    output hsd_ltsm_pkg::report_data_t                   o_post_data,
    output logic                                         o_resend,
    output logic                                         o_step,
    output hsd_ltsm_pkg::tcode_t                         o_step_code,
    output logic                                         o_step_ready,
    output hsd_ltsm_pkg::report_data_t                   o_step_data,
    output logic                                         o_down,
    output logic                                         o_restart,
    output logic                                         o_restart_hello,
    input  logic                                         i_report_idle,
    input  logic                                         i_step_done,
    input  logic                                         i_own_sel_enable,
    input  logic                                         i_hello_new,
    input  logic                                         i_hello_fresh,
    input  logic                                         i_hello_resend,
    input  logic                                         i_hello_done,
    input  logic                                         i_partner_prbs,
    input  logic                                         i_partner_retrain,
    input  phy_mask_t                  [NUM_MODULES-1:0] i_partner_good,
    input  hsd_ltsm_pkg::param_t                         i_partner_param,
    output logic                                         o_clock_check,
    output logic                                         o_clock_load,
    output logic                                         o_pass_load,
    output logic                                         o_good_load,
    output logic                                         o_request_load,
    output logic                                         o_width_load,
    input  logic                                         i_stable,
    input  phy_mask_t                  [NUM_MODULES-1:0] i_found,
    input  phy_mask_t                  [NUM_MODULES-1:0] i_clk_set,
    input  phy_mask_t                  [NUM_MODULES-1:0] i_rx_good,
    input  logic                                         i_tx_half,
    input  logic                                         i_rx_half,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       [NUM_MODULES-1:0] i_tx_modules,
    input  logic                       [NUM_MODULES-1:0] i_rx_modules
    /* verilator lint_on UNUSEDSIGNAL */
);

  import hsd_ltsm_pkg::*;

  // Release of a full reorder buffer, one chunk per cycle, and its two stages
  localparam int unsigned CLEAR_HOLD_MAX = REORDER_FLITS * BEATS_PER_FLIT + 2;
  localparam int unsigned CLEAR_HOLD_W = $clog2(CLEAR_HOLD_MAX + 1);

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

  typedef logic [TIMER_W-1:0] timer_t;

  ltsm_state_e          state_r;
  ltsm_state_e          state_nxt;
  timer_t               timer_r;
  timer_t               timer_nxt;
  phase_e               phase_r;
  phase_e               phase_nxt;
  logic                 armed_r;
  logic                 armed_nxt;

  // Link state
  logic                 link_up_r;
  logic                 link_up_nxt;
  logic           [3:0] fails_r;
  logic           [3:0] fails_nxt;
  pool_vec_t            pool_r;
  pool_vec_t            pool_nxt;
  logic                 sel_mode_r;
  logic                 sel_mode_nxt;

  // One-cycle outputs
  logic                 sweep_start_nxt;
  logic                 align_search_nxt;
  logic                 map_load_nxt;
  logic                 pool_load_nxt;
  logic                 replay_all_nxt;
  logic                 link_clear_nxt;
  logic                 evt_link_up_nxt;
  logic                 evt_link_down_nxt;
  logic                 evt_retrain_nxt;
  logic                 evt_train_fail_nxt;

  logic                 sweep_start_r;
  logic                 align_search_r;
  logic                 map_load_r;
  logic                 pool_load_r;
  logic                 replay_all_r;
  logic                 link_clear_r;
  logic                 clear_wait_r;
  logic                 clear_pend;
  logic                 evt_link_up_r;
  logic                 evt_link_down_r;
  logic                 evt_retrain_r;
  logic                 evt_train_fail_r;
  logic                 evt_lane_fail_r;
  retrain_cause_e       retrain_cause_r;
  retrain_cause_e       retrain_cause;
  tx_pattern_e          pattern_r;
  logic                 link_active_r;

  // ==========================================================================
  // Decoded inputs
  // ==========================================================================

  repair_t              own_repair;
  logic                 timed_out;
  logic                 no_framing;
  logic                 retrain_trigger;
  logic                 param_ok;
  timer_t               state_limit;

  assign own_repair.fec_request = i_fec_request;
  assign own_repair.good = i_rx_good[0];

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
                        || i_rp_timeout_burst || i_sw_retrain || i_partner_retrain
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

  // ==========================================================================
  // Report contents and the PARAM check
  // ==========================================================================

  report_data_t clock_data;
  report_data_t sweep_data;
  report_data_t repair_data;
  report_data_t param_data;
  pool_vec_t    partner_pools;

  if (NUM_MODULES > 1) begin : g_bonded
    phy_mask_t     [NUM_MODULES-1:0] swept;
    modules_code_t                   tx_modules;
    modules_code_t                   rx_modules;
    modules_code_t                   partner_tx_modules;
    modules_code_t                   partner_rx_modules;
    logic                            widths_ok;

    assign swept = i_dll_lane_pass & i_clk_set;
    assign clock_data = bonded_lanes(i_found[0], i_found[1]);
    assign sweep_data = bonded_lanes(swept[0], swept[1]);

    always_comb begin
      repair_data                                = DATA_W'(own_repair);
      repair_data[BOND_LANES_LSB+:NUM_PHY_LANES] = i_rx_good[1];
      repair_data[BOND_APART_BIT]                = !i_rx_modules_in_range;
    end

    assign param_data = DATA_W'({
      i_sel_enable,
      i_map_rx_half,
      i_map_tx_half,
      with_modules(OWN_POOLS, modules_code(i_map_tx_modules), modules_code(i_map_rx_modules))
    });

    // Own modules as loaded with the widths, and the partner's
    assign tx_modules = modules_code(i_tx_modules);
    assign rx_modules = modules_code(i_rx_modules);
    assign partner_tx_modules = tx_modules_of(i_partner_param.pools);
    assign partner_rx_modules = rx_modules_of(i_partner_param.pools);

    assign widths_ok = (i_partner_param.tx_half == i_rx_half)
                    && (i_partner_param.rx_half == i_tx_half)
                    && (partner_tx_modules == rx_modules)
                    && (partner_rx_modules == tx_modules);

    assign param_ok = widths_ok && (!link_up_r || pools_match(i_partner_param.pools));

    always_comb begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        partner_pools[c] = CRED_CNT_W'(i_partner_param.pools[c][POOL_LOW_W-1:0]) << UNIT_SH;
      end
    end
  end else begin : g_single
    assign clock_data = DATA_W'(i_found);
    assign sweep_data = DATA_W'(i_dll_lane_pass & i_clk_set);
    assign repair_data = DATA_W'(own_repair);
    assign param_data = DATA_W'({i_sel_enable, i_map_rx_half, i_map_tx_half, OWN_POOLS});

    assign param_ok = (i_partner_param.tx_half == i_rx_half)
                   && (i_partner_param.rx_half == i_tx_half)
                   && (!link_up_r || (i_partner_param.pools == OWN_POOLS));

    always_comb begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        partner_pools[c] = CRED_CNT_W'(i_partner_param.pools[c]) << UNIT_SH;
      end
    end
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  // Transition requests, applied at the end of the block
  logic         enter_req;
  ltsm_state_e  enter_state;
  logic         step_req;
  tcode_t       step_code;
  logic         step_ready;
  report_data_t step_data;
  logic         post_req;
  logic         post_load;
  report_data_t post_data;
  logic         resend_req;
  logic         restart_req;
  ltsm_state_e  restart_state;
  logic         fail_req;
  logic         down_req;

  always_comb begin
    enter_req          = 1'b0;
    enter_state        = state_r;
    step_req           = 1'b0;
    step_code          = TC_HELLO;
    step_ready         = 1'b0;
    step_data          = '0;
    post_req           = 1'b0;
    post_load          = 1'b0;
    post_data          = '0;
    resend_req         = 1'b0;
    restart_req        = 1'b0;
    restart_state      = LT_RESET;
    fail_req           = 1'b0;
    down_req           = 1'b0;
    o_clock_load       = 1'b0;
    o_pass_load        = 1'b0;
    o_good_load        = 1'b0;
    o_request_load     = 1'b0;
    o_width_load       = 1'b0;
    state_nxt          = state_r;
    timer_nxt          = (timer_r == '1) ? timer_r : timer_r + 1'b1;
    phase_nxt          = phase_r;
    armed_nxt          = armed_r;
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

    // ------------------------------------------------------------------------
    // Link-down, failure and restart
    // ------------------------------------------------------------------------
    if (link_up_r && (i_hello_fresh || i_treq_fail || i_rreq_fail)) begin
      down_req      = 1'b1;
      restart_req   = 1'b1;
      restart_state = LT_RESET;
    end else if (timed_out || (i_treq_fail && (state_r != LT_RESET))) begin
      fail_req = 1'b1;
    end else if (i_hello_new && (state_r != LT_RESET) && (state_r != LT_SB_HELLO)) begin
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

        LT_SB_HELLO: begin
          if (i_hello_resend) begin
            resend_req = 1'b1;
          end else if (i_hello_done) begin
            enter_req   = 1'b1;
            enter_state = LT_CLK_CHECK;
            step_req    = 1'b1;
            step_code   = TC_CLOCK;
          end
        end

        LT_CLK_CHECK: begin
          if (i_step_done) begin
            enter_req   = 1'b1;
            enter_state = LT_DLL_TRAIN;
            step_req    = 1'b1;
            step_code   = TC_PRBS;
            step_ready  = 1'b1;
          end else if (i_report_idle && i_stable) begin
            o_clock_load = 1'b1;
            post_req     = 1'b1;
            post_load    = 1'b1;
            post_data    = clock_data;
          end
        end

        // PRBS exchange, sweep, pass-set exchange
        LT_DLL_TRAIN: begin
          unique case (phase_r)
            PH_EXCHANGE: begin
              if (i_step_done) begin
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
                o_pass_load = 1'b1;
                post_req    = 1'b1;
                post_load   = 1'b1;
                post_data   = sweep_data;
                phase_nxt   = PH_RESULT;
              end
            end
            default: begin
              if (i_step_done) begin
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
          if (i_step_done) begin
            enter_req      = 1'b1;
            enter_state    = LT_REPAIR;
            step_req       = 1'b1;
            step_code      = TC_REPAIR;
            step_ready     = 1'b1;
            step_data      = repair_data;
            o_request_load = 1'b1;
          end else if (i_report_idle) begin
            if (!i_align_done) armed_nxt = 1'b1;
            if (armed_r && i_align_done) begin
              o_good_load = 1'b1;
              post_req    = 1'b1;
            end
          end
        end

        // Report exchange, then map load and check
        LT_REPAIR: begin
          unique case (phase_r)
            PH_EXCHANGE: begin
              if (i_step_done) begin
                map_load_nxt = 1'b1;
                phase_nxt    = PH_WORK;
              end
            end
            PH_WORK: phase_nxt = PH_RESULT;
            default: begin
              if (i_map_tx_ok && i_map_rx_ok) begin
                o_width_load = 1'b1;
                enter_req    = 1'b1;
                enter_state  = LT_PARAM;
                step_req     = 1'b1;
                step_code    = TC_PARAM;
                step_ready   = 1'b1;
                step_data    = param_data;
              end else begin
                fail_req = 1'b1;
              end
            end
          endcase
        end

        LT_PARAM: begin
          if (i_step_done && param_ok) begin
            enter_req       = 1'b1;
            enter_state     = LT_ACTIVE;
            step_req        = 1'b1;
            step_code       = TC_RETRAIN;
            evt_link_up_nxt = 1'b1;
            fails_nxt       = '0;
            sel_mode_nxt    = i_partner_param.sel_enable && i_own_sel_enable;
            if (link_up_r) begin
              replay_all_nxt = 1'b1;
            end else begin
              link_up_nxt   = 1'b1;
              pool_load_nxt = 1'b1;
              pool_nxt      = partner_pools;
            end
          end else if (i_step_done) begin
            fail_req = 1'b1;
          end
        end

        LT_ACTIVE: begin
          if (retrain_trigger) begin
            enter_req       = 1'b1;
            enter_state     = LT_RETRAIN;
            evt_retrain_nxt = 1'b1;
            resend_req      = 1'b1;
          end
        end

        LT_RETRAIN: begin
          if (i_step_done) begin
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
      fails_nxt         = '0;
      link_clear_nxt    = 1'b1;
      evt_link_down_nxt = 1'b1;
    end

    if (restart_req) begin
      state_nxt = restart_state;
      timer_nxt = '0;
      phase_nxt = PH_EXCHANGE;
    end
  end

  assign o_post          = post_req;
  assign o_post_load     = post_load;
  assign o_post_data     = post_data;
  assign o_resend        = resend_req;
  assign o_step          = step_req;
  assign o_step_code     = step_code;
  assign o_step_ready    = step_ready;
  assign o_step_data     = step_data;
  assign o_down          = down_req;
  assign o_restart       = restart_req;
  assign o_restart_hello = (restart_state == LT_SB_HELLO);
  assign o_clock_check   = (state_r == LT_CLK_CHECK);

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= LT_RESET;
      timer_r    <= '0;
      phase_r    <= PH_EXCHANGE;
      armed_r    <= 1'b0;
      link_up_r  <= 1'b0;
      fails_r    <= '0;
      pool_r     <= '0;
      sel_mode_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      timer_r    <= timer_nxt;
      phase_r    <= phase_nxt;
      armed_r    <= armed_nxt;
      link_up_r  <= link_up_nxt;
      fails_r    <= fails_nxt;
      pool_r     <= pool_nxt;
      sel_mode_r <= sel_mode_nxt;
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
      evt_lane_fail_r  <= map_load_r && ((i_partner_good != '1) || (i_rx_good != '1));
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

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_dll_sweep_start = sweep_start_r;
  assign o_dll_track_en    = link_active_r;
  assign o_align_search    = align_search_r;
  assign o_map_load        = map_load_r;
  assign o_tx_pattern      = pattern_r;
  assign o_rp_replay_all   = replay_all_r;
  assign o_pool_load       = pool_load_r;
  assign o_partner_pool    = pool_r;
  assign o_state           = state_r;
  assign o_link_active     = link_active_r;
  assign o_link_up         = link_up_r;
  assign o_link_clear      = link_clear_r;
  assign o_evt_link_up     = evt_link_up_r;
  assign o_evt_link_down   = evt_link_down_r;
  assign o_evt_retrain     = evt_retrain_r;
  assign o_evt_train_fail  = evt_train_fail_r;
  assign o_evt_lane_fail   = evt_lane_fail_r;
  assign o_retrain_cause   = retrain_cause_r;
  assign o_sel_mode        = sel_mode_r;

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
  a_pattern_active: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    link_active_r |-> (pattern_r == PAT_FLIT))
    else $error("hsd_ltsm: active without flit pattern");
  a_sweep_after_prbs: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    sweep_start_nxt |-> i_partner_prbs)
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

  // Replay mode in effect
  cp_mode_selective: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    link_active_r && sel_mode_r);
  cp_mode_go_back_n: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    link_active_r && !sel_mode_r);
`endif
  // verilog_format: on

endmodule
