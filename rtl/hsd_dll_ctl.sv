// ============================================================================
// hsd_dll_ctl.sv : eye training and drift tracking of all lanes
// ============================================================================

module hsd_dll_ctl
  import hsd_pkg::*;
  import hsd_dll_ctl_pkg::*;
#(
    parameter int unsigned NUM_MODULES = 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  phy_words_t [NUM_MODULES-1:0] i_rx_word,
    input  phy_mask_t  [NUM_MODULES-1:0] i_rx_valid,
    input  phy_words_t [NUM_MODULES-1:0] i_mon_word,
    output phy_codes_t [NUM_MODULES-1:0] o_data_code,
    output phy_codes_t [NUM_MODULES-1:0] o_mon_code,
    input  code_t                        i_min_width,
    input  limit_t                       i_mismatch_limit,
    input  phy_mask_t  [NUM_MODULES-1:0] i_lane_enable,
    input  logic                         i_sweep_start,
    output logic                         o_sweep_done,
    output phy_mask_t  [NUM_MODULES-1:0] o_lane_pass,
    input  logic                         i_track_en,
    input  phy_mask_t  [NUM_MODULES-1:0] i_rx_good,
    output logic                         o_retrain_req,
    output phy_codes_t [NUM_MODULES-1:0] o_eye_lo,
    output phy_codes_t [NUM_MODULES-1:0] o_eye_hi,
    output logic                         o_retrain_move,
    output phy_mask_t  [NUM_MODULES-1:0] o_move_done,
    output phy_mask_t  [NUM_MODULES-1:0] o_move_fail,
    output logic       [NUM_MODULES-1:0] o_move_active,
    output lane_idx_t  [NUM_MODULES-1:0] o_move_lane,
    output logic       [NUM_MODULES-1:0] o_move_down,
    output logic       [NUM_MODULES-1:0] o_move_to_mon,
    output logic       [NUM_MODULES-1:0] o_move_to_data,
    output logic       [NUM_MODULES-1:0] o_move_commit,
    input  phy_mask_t  [NUM_MODULES-1:0] i_move_room_down,
    input  phy_mask_t  [NUM_MODULES-1:0] i_move_room_up,
    input  logic                         i_pm_idle,
    input  logic                         i_pm_catch_up,
    output logic                         o_move_hold,
    output logic                         o_move_urgent
);

  // --------------------------------------------------------------------------
  // Timing
  // --------------------------------------------------------------------------
  // SETTLE_WORDS covers the PHY's code latency plus the four flops between
  // the PHY and the error flags. FINISH_STEPS holds the sweep-done flag back
  // until the final codes have taken effect in the PHY.
  localparam int unsigned SETTLE_WORDS = 8;
  localparam int unsigned SWEEP_WORDS = 128;
  localparam int unsigned CAL_WORDS = 32;
  localparam int unsigned TRACK_WORDS = 16;
  localparam int unsigned MOVE_WORDS = 64;
  localparam int unsigned TRACK_PERIOD = 4096;
  localparam int unsigned FIRST_PERIOD = 512;
  localparam int unsigned TRACK_SPAN = 3;
  localparam int unsigned CAL_MARGIN = 8;
  localparam int unsigned EDGE_GUARD = 2;
  localparam int unsigned FLUSH_CYCLES = 4;
  localparam int unsigned FINISH_STEPS = CODE_LATENCY + 2;
  localparam int unsigned DWELL_W = $clog2(SETTLE_WORDS + SWEEP_WORDS);
  localparam int unsigned TIMER_W = $clog2(TRACK_PERIOD);
  localparam int unsigned CATCH_UP_W = 5;
  localparam int unsigned AUX_W = 3;
  localparam code_t TRACK_STEPS = code_t'(2 * TRACK_SPAN + 1);

  // An update occupies the UPDATE_LEAD cycles before its cycle 0, the first
  // cycle with its first walk code at the PHY. A move that rises no later than
  // update cycle MOVE_LAST_PICK ends before cycle -UPDATE_LEAD of the next
  // update, even the longest. move_fits compares the same number with timer_r
  // in the cycle of the pick. The pick is one cycle before the rise and
  // timer_r is the update cycle plus one, so the two offsets cancel.
  localparam int unsigned MOVE_CYCLES = move_cycles(
      TRACK_SPAN, SETTLE_WORDS, TRACK_WORDS, MOVE_WORDS
  );
  localparam int unsigned UPDATE_LEAD = 2;
  localparam int unsigned MOVE_LAST_PICK = TRACK_PERIOD - UPDATE_LEAD - MOVE_CYCLES;
  localparam code_t CODE_MAX = code_t'(NUM_CODES - 1);

  typedef enum logic [2:0] {
    SQ_IDLE   = 3'd0,
    SQ_LOAD   = 3'd1,
    SQ_DWELL  = 3'd2,
    SQ_FLUSH  = 3'd3,
    SQ_LATCH  = 3'd4,
    SQ_FINISH = 3'd5,
    SQ_READY  = 3'd6
  } seq_state_e;

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  seq_state_e                   state_r;
  seq_state_e                   state_nxt;
  phase_e                       phase_r;
  phase_e                       phase_nxt;
  logic                         start_r;
  logic                         start_nxt;
  code_t                        index_r;
  code_t                        index_nxt;
  logic       [    DWELL_W-1:0] dwell_r;
  logic       [    DWELL_W-1:0] dwell_nxt;
  logic       [    DWELL_W-1:0] dwell_last;
  logic       [      AUX_W-1:0] aux_r;
  logic       [      AUX_W-1:0] aux_nxt;
  logic       [    TIMER_W-1:0] timer_r;
  logic                         done_r;
  logic                         done_nxt;
  logic                         second_r;
  logic                         second_nxt;
  logic                         step_end;
  logic                         phase_last;
  phy_mask_t  [NUM_MODULES-1:0] walk_last;
  ctl_t                         ctl;

  always_comb begin
    case (phase_r)
      PH_SWEEP: dwell_last = DWELL_W'(SETTLE_WORDS + SWEEP_WORDS - 1);
      PH_CAL:   dwell_last = DWELL_W'(SETTLE_WORDS + CAL_WORDS - 1);
      default:  dwell_last = DWELL_W'(SETTLE_WORDS + TRACK_WORDS - 1);
    endcase
  end

  assign step_end = (state_r == SQ_DWELL) && (dwell_r == dwell_last);

  // Updates run from the end of training, so drift since calibration is
  // taken out before flits flow. They wait while idle, and catch-up updates
  // start as soon as the last one ends. Idle stops an update in its walks,
  // before any result is taken.
  logic                  track_start;
  logic                  track_abort;
  logic [CATCH_UP_W-1:0] pending_r;

  assign track_start = (state_r == SQ_READY) && !i_pm_idle && (timer_r == '1 || pending_r != '0);
  assign track_abort = i_pm_idle && (state_r == SQ_LOAD || state_r == SQ_DWELL) &&
      (phase_r == PH_TRACK_LO || phase_r == PH_TRACK_HI);

  always_comb begin
    case (phase_r)
      PH_SWEEP: phase_last = (index_r == CODE_MAX);
      PH_CAL:   phase_last = &walk_last;
      default:  phase_last = (index_r == TRACK_STEPS - 1'b1);
    endcase
  end

  always_comb begin
    state_nxt = state_r;
    phase_nxt = phase_r;
    start_nxt = start_r;
    index_nxt = index_r;
    dwell_nxt = dwell_r + 1'b1;
    aux_nxt = aux_r + 1'b1;
    done_nxt = done_r;
    second_nxt = second_r;

    case (state_r)
      SQ_LOAD: begin
        state_nxt = SQ_DWELL;
        start_nxt = 1'b0;
        dwell_nxt = '0;
      end
      SQ_DWELL: begin
        if (step_end) begin
          index_nxt = index_r + 1'b1;
          state_nxt = SQ_LOAD;
          if (phase_last) begin
            aux_nxt = '0;
            case (phase_r)
              PH_SWEEP, PH_CAL: state_nxt = SQ_FLUSH;
              PH_TRACK_LO: begin
                phase_nxt = PH_TRACK_HI;
                index_nxt = '0;
              end
              default:          state_nxt = SQ_FINISH;
            endcase
          end
        end
      end
      // Calibration walks twice, so that each lane can keep a walk whose
      // edges are not split by a drifting code boundary
      SQ_FLUSH: begin
        if (aux_r == AUX_W'(FLUSH_CYCLES - 1)) begin
          aux_nxt   = '0;
          state_nxt = second_r ? SQ_FINISH : SQ_LATCH;
        end
      end
      SQ_LATCH: begin
        state_nxt  = SQ_LOAD;
        phase_nxt  = PH_CAL;
        start_nxt  = 1'b1;
        index_nxt  = '0;
        second_nxt = (phase_r == PH_CAL);
      end
      SQ_FINISH: begin
        if (aux_r == AUX_W'(FINISH_STEPS - 1)) begin
          state_nxt = SQ_READY;
          phase_nxt = PH_IDLE;
          done_nxt  = 1'b1;
        end
      end
      SQ_READY: begin
        if (track_start) begin
          state_nxt = SQ_LOAD;
          phase_nxt = PH_TRACK_LO;
          start_nxt = 1'b1;
          index_nxt = '0;
        end
      end
      default: ;
    endcase

    if (track_abort) begin
      state_nxt = SQ_READY;
      phase_nxt = PH_IDLE;
    end

    if (i_sweep_start) begin
      state_nxt  = SQ_LOAD;
      phase_nxt  = PH_SWEEP;
      start_nxt  = 1'b1;
      index_nxt  = '0;
      done_nxt   = 1'b0;
      second_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SQ_IDLE;
      phase_r <= PH_IDLE;
      start_r <= 1'b0;
      index_r <= '0;
      dwell_r <= '0;
      aux_r <= '0;
      done_r <= 1'b0;
      second_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      phase_r <= phase_nxt;
      start_r <= start_nxt;
      index_r <= index_nxt;
      dwell_r <= dwell_nxt;
      aux_r <= aux_nxt;
      done_r <= done_nxt;
      second_r <= second_nxt;
    end
  end

  // Update period, restarted by every update. The first update comes
  // FIRST_PERIOD cycles after training, so that calibration results a whole
  // period old are never carried into an idle period right after link-up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !done_r) begin
      timer_r <= TIMER_W'(TRACK_PERIOD - FIRST_PERIOD);
    end else if (track_start) begin
      timer_r <= '0;
    end else begin
      timer_r <= timer_r + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Lane controls
  // --------------------------------------------------------------------------
  // The mismatch limit is registered once here for the lanes and the move
  // unit, which each take it as a step starts.
  limit_t limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else begin
      limit_r <= i_mismatch_limit;
    end
  end

  assign ctl.phase      = phase_r;
  assign ctl.start      = start_r && (state_r == SQ_LOAD);
  assign ctl.latch      = (state_r == SQ_LATCH);
  assign ctl.load       = (state_r == SQ_LOAD);
  assign ctl.index      = index_r;
  assign ctl.accumulate = (state_r == SQ_DWELL) && (dwell_r >= DWELL_W'(SETTLE_WORDS));
  assign ctl.step_end   = step_end;
  assign ctl.finish     = (state_r == SQ_FINISH) && (aux_r == AUX_W'(0));
  assign ctl.settle     = (state_r == SQ_FINISH) && (aux_r == AUX_W'(1));
  assign ctl.apply      = (state_r == SQ_FINISH) && (aux_r == AUX_W'(2));
  assign ctl.due_clear  = !i_track_en || i_sweep_start;
  assign ctl.track_stop = track_abort;
  assign ctl.limit      = limit_r;

  // --------------------------------------------------------------------------
  // Lanes in use
  // --------------------------------------------------------------------------
  // The receive good set only changes in training, so one cycle of delay
  // costs nothing and keeps the fanout to every lane off the input path.
  phy_mask_t [NUM_MODULES-1:0] good_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      good_r <= '0;
    end else begin
      good_r <= i_rx_good;
    end
  end

  // --------------------------------------------------------------------------
  // Catch-up after idle
  // --------------------------------------------------------------------------
  // periods_r counts the whole update periods missed in idle, including an
  // update that idle stopped, and saturates. The catch-up runs that many
  // updates, and at least one.
  logic [CATCH_UP_W-1:0] periods_r;
  logic [CATCH_UP_W-1:0] catch_up_count;
  logic                  period_missed;

  assign period_missed  = track_abort || (i_pm_idle && timer_r == '1);
  assign catch_up_count = (periods_r == '0) ? CATCH_UP_W'(1) : periods_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_track_en || i_sweep_start) begin
      periods_r <= '0;
      pending_r <= '0;
    end else begin
      if (i_pm_catch_up) periods_r <= '0;
      else if (period_missed && periods_r != '1) periods_r <= periods_r + 1'b1;
      if (i_pm_catch_up) pending_r <= catch_up_count - CATCH_UP_W'(track_start);
      else if (track_start && pending_r != '0) pending_r <= pending_r - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  // Lane l of module m is lane 18m + l of the link
  phy_mask_t     [NUM_MODULES-1:0] lane_retrain;
  phy_mask_t     [NUM_MODULES-1:0] lane_due;
  phy_mask_t     [NUM_MODULES-1:0] lane_due_down;
  phy_distance_t [NUM_MODULES-1:0] lane_distance;
  phy_cal_t      [NUM_MODULES-1:0] lane_cal;
  phy_mask_t     [NUM_MODULES-1:0] move_sel;
  move_cmd_t     [NUM_MODULES-1:0] move_cmd;

  for (genvar p = 0; p < NUM_MODULES * NUM_PHY_LANES; p++) begin : g_lane
    localparam int unsigned M = p / NUM_PHY_LANES;
    localparam int unsigned L = p % NUM_PHY_LANES;

    hsd_dll_ctl_lane #(
        .CAL_MARGIN(CAL_MARGIN),
        .TRACK_SPAN(TRACK_SPAN),
        .EDGE_GUARD(EDGE_GUARD)
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_rx_word     (i_rx_word[M][L]),
        .i_rx_valid    (i_rx_valid[M][L]),
        .i_mon_word    (i_mon_word[M][L]),
        .o_data_code   (o_data_code[M][L]),
        .o_mon_code    (o_mon_code[M][L]),
        .i_enable      (i_lane_enable[M][L]),
        .i_use         (good_r[M][L]),
        .i_min_width   (i_min_width),
        .i_ctl         (ctl),
        .o_walk_last   (walk_last[M][L]),
        .o_pass        (o_lane_pass[M][L]),
        .o_retrain     (lane_retrain[M][L]),
        .o_eye_lo      (o_eye_lo[M][L]),
        .o_eye_hi      (o_eye_hi[M][L]),
        .i_move_sel    (move_sel[M][L]),
        .i_move        (move_cmd[M]),
        .o_due         (lane_due[M][L]),
        .o_due_down    (lane_due_down[M][L]),
        .o_due_distance(lane_distance[M][L]),
        .o_cal         (lane_cal[M][L])
    );
  end

  // --------------------------------------------------------------------------
  // Eye-copy moves
  // --------------------------------------------------------------------------
  logic                        move_fits;
  logic                        move_idle;
  logic      [NUM_MODULES-1:0] move_track_en;
  phy_mask_t [NUM_MODULES-1:0] move_retrain;
  logic      [NUM_MODULES-1:0] module_cause;
  logic      [NUM_MODULES-1:0] module_retrain_req;
  logic      [NUM_MODULES-1:0] module_retrain_move;

  // A moving lane cannot take part in an update, so a move is only picked
  // when even the longest one ends before the next update. The move unit
  // picks after three free cycles, all inside the window, and its move is
  // active from the next cycle on.
  assign move_fits = (timer_r <= TIMER_W'(MOVE_LAST_PICK));
  assign move_idle = (state_r == SQ_READY) && move_fits && (pending_r == '0) && !i_pm_idle;

  // A retrain trains every lane of the link, so a cause in one module must bar
  // the move starts of every module. Each move unit therefore sees the causes
  // of the other modules on its lane 0, and its failure pulse is the same
  // cycle as its own retrain cause.
  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      module_cause[m] = (lane_retrain[m] != '0) || (o_move_fail[m] != '0);
    end
    for (int m = 0; m < NUM_MODULES; m++) begin
      move_retrain[m] = lane_retrain[m];
      for (int other = 0; other < NUM_MODULES; other++) begin
        if (other != m) move_retrain[m][0] = move_retrain[m][0] || module_cause[other];
      end
    end
  end

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_move
    // Idle cuts a move as tracking off does, except in the cycle of a committed
    // return, because the aligner takes that return in the same cycle.
    assign move_track_en[m] = i_track_en && (!i_pm_idle || (o_move_to_data[m] && o_move_commit[m]));

    hsd_dll_ctl_move #(
        .EDGE_GUARD  (EDGE_GUARD),
        .TRACK_SPAN  (TRACK_SPAN),
        .SETTLE_WORDS(SETTLE_WORDS),
        .WALK_WORDS  (TRACK_WORDS),
        .CHECK_WORDS (MOVE_WORDS)
    ) u_move (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_rx_word     (i_rx_word[m]),
        .i_rx_valid    (i_rx_valid[m]),
        .i_mon_word    (i_mon_word[m]),
        .i_min_width   (i_min_width),
        .i_limit       (limit_r),
        .i_track_en    (move_track_en[m]),
        .i_sweep_start (i_sweep_start),
        .i_due_clear   (ctl.due_clear),
        .i_idle        (move_idle),
        .i_lane_retrain(move_retrain[m]),
        .i_due         (lane_due[m]),
        .i_due_down    (lane_due_down[m]),
        .i_distance    (lane_distance[m]),
        .i_cal         (lane_cal[m]),
        .i_room_down   (i_move_room_down[m]),
        .i_room_up     (i_move_room_up[m]),
        .o_sel         (move_sel[m]),
        .o_cmd         (move_cmd[m]),
        .o_retrain_req (module_retrain_req[m]),
        .o_retrain_move(module_retrain_move[m]),
        .o_done        (o_move_done[m]),
        .o_fail        (o_move_fail[m]),
        .o_active      (o_move_active[m]),
        .o_lane        (o_move_lane[m]),
        .o_down        (o_move_down[m]),
        .o_to_mon      (o_move_to_mon[m]),
        .o_to_data     (o_move_to_data[m]),
        .o_commit      (o_move_commit[m])
    );
  end

  // Every unit sees the same causes, so their requests are equal
  assign o_retrain_req  = module_retrain_req[0];
  assign o_retrain_move = |module_retrain_move;

  // --------------------------------------------------------------------------
  // Own HOLD
  // --------------------------------------------------------------------------
  logic hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= (lane_due != '0) || (o_move_active != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Urgent HOLD
  // --------------------------------------------------------------------------
  // Two or more flags set, by a tree of (any, two) pairs so that the depth
  // grows with the log of the lane count
  function automatic logic two_or_more(input phy_mask_t flags);
    phy_mask_t any;
    phy_mask_t two;
    any = flags;
    two = '0;
    for (int step = 1; step < NUM_PHY_LANES; step = 2 * step) begin
      for (int i = 0; i + step < NUM_PHY_LANES; i = i + 2 * step) begin
        two[i] = two[i] || two[i+step] || (any[i] && any[i+step]);
        any[i] = any[i] || any[i+step];
      end
    end
    return two[0];
  endfunction

  phy_mask_t [NUM_MODULES-1:0] lane_waiting;
  logic      [NUM_MODULES-1:0] module_pair;
  phy_mask_t [NUM_MODULES-1:0] lane_near;
  logic                        urgent_r;

  // The flag of a lane clears one cycle after its move starts. It is masked
  // by the select so that the urgency falls right after the start.
  assign lane_waiting = lane_due & ~move_sel;

  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      module_pair[m] = two_or_more(lane_waiting[m]);
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        lane_near[m][l] = lane_waiting[m][l] &&
            (lane_distance[m][l] <= distance_t'(URGENT_DISTANCE));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      urgent_r <= 1'b0;
    end else begin
      urgent_r <= (module_pair != '0) || (lane_near != '0);
    end
  end

  assign o_move_hold   = hold_r;
  assign o_move_urgent = urgent_r;
  assign o_sweep_done  = done_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Cycle of the update period, counted from cycle 0 of the last update that
  // started. It is held at its top from reset and from a sweep start until the
  // first update.
  localparam int unsigned MOVE_RISE_FIRST = 358;
  localparam int unsigned MOVE_RISE_LAST = 3575;
  int unsigned update_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sweep_start) begin
      update_cycle_r <= '1;
    end else if (ctl.start && ctl.phase == PH_TRACK_LO) begin
      update_cycle_r <= 0;
    end else if (update_cycle_r != '1) begin
      update_cycle_r <= update_cycle_r + 1;
    end
  end

  // verilog_format: off
  a_retrain_pulse: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_retrain_req |=> !o_retrain_req)
    else $error("hsd_dll_ctl: retrain request longer than one cycle");
  a_move_cause: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_retrain_move |-> o_retrain_req)
    else $error("hsd_dll_ctl: move cause without a retrain request");
  a_pass_after_done: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (o_lane_pass != '0) |-> o_sweep_done || state_r == SQ_FINISH || state_r == SQ_LOAD)
    else $error("hsd_dll_ctl: lane pass before the sweep finished");
  a_update_fits: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    timer_r == '1 && i_track_en && !i_sweep_start && done_r |-> state_r == SQ_READY)
    else $error("hsd_dll_ctl: tracking update overran its period");
  a_no_walk_in_idle: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_pm_idle && $past(i_pm_idle) |->
      !((state_r == SQ_LOAD || state_r == SQ_DWELL) &&
        (phase_r == PH_TRACK_LO || phase_r == PH_TRACK_HI)))
    else $error("hsd_dll_ctl: tracking walk while idle");
  a_no_move_in_idle: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_pm_idle && $past(i_pm_idle) |-> o_move_active == '0)
    else $error("hsd_dll_ctl: eye-copy move while idle");
  a_urgent_held: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_move_urgent |-> o_move_hold)
    else $error("hsd_dll_ctl: urgent HOLD without own HOLD");
  a_hold_in_move: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_move_active != '0 |=> o_move_hold)
    else $error("hsd_dll_ctl: own HOLD low during a move");
  a_requests_agree: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    module_retrain_req == '0 || module_retrain_req == '1)
    else $error("hsd_dll_ctl: move units disagree on the retrain request");
  a_move_cause_module: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (o_move_fail != '0) |=> o_retrain_req && o_retrain_move)
    else $error("hsd_dll_ctl: failed move without a move retrain request");
  a_period_from_done: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $rose(done_r) |-> timer_r == TIMER_W'(TRACK_PERIOD - FIRST_PERIOD))
    else $error("hsd_dll_ctl: first update period not started at the end of training");
  a_period_restart: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    track_start |=> timer_r == '0)
    else $error("hsd_dll_ctl: update period not restarted by an update");
  a_no_move_in_update: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_move_active != '0 |-> !track_start && state_r == SQ_READY)
    else $error("hsd_dll_ctl: eye-copy move active while an update runs");
  a_update_when_due: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == SQ_READY && timer_r == '1 && !i_pm_idle && !i_sweep_start |=> state_r == SQ_LOAD)
    else $error("hsd_dll_ctl: due tracking update did not start");
  a_unused_not_due: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    ##1 (lane_due & ~$past(good_r)) == '0)
    else $error("hsd_dll_ctl: due flag on a lane outside the good set");
  a_unused_no_retrain: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    ##1 (lane_retrain & ~$past(good_r)) == '0)
    else $error("hsd_dll_ctl: retrain cause from a lane outside the good set");
  a_hold_from_used: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    ##2 o_move_hold |-> $past(((lane_due & $past(good_r)) != '0) || (o_move_active != '0)))
    else $error("hsd_dll_ctl: own HOLD without a due lane of the good set or a move");
  a_two_walks: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == SQ_FINISH && phase_r == PH_CAL |-> second_r)
    else $error("hsd_dll_ctl: calibration finished after one walk");
  // verilog_format: on
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_move_checks
    // verilog_format: off
    a_move_in_use: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      $rose(o_move_active[m]) |-> good_r[m][o_move_lane[m]])
      else $error("hsd_dll_ctl: move of a lane outside the good set");
    a_move_rise: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      $rose(o_move_active[m]) |->
        update_cycle_r >= MOVE_RISE_FIRST && update_cycle_r <= MOVE_RISE_LAST)
      else $error("hsd_dll_ctl: move started outside cycles %0d to %0d of an update period",
                  MOVE_RISE_FIRST, MOVE_RISE_LAST);
    // verilog_format: on
  end
  if (NUM_MODULES > 1) begin : g_bonded_covers
    // verilog_format: off
    cp_moves_overlap: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_move_active == '1);
    // verilog_format: on
  end
`endif

endmodule
