// ============================================================================
// hsd_dll_ctl_lane.sv : eye measurement and code control of one lane
// ============================================================================

module hsd_dll_ctl_lane
  import hsd_pkg::*;
#(
    parameter  int unsigned CAL_MARGIN = 8,
    parameter  int unsigned TRACK_SPAN = 3,
    parameter  int unsigned EDGE_GUARD = 2,
    localparam int unsigned SUM_W      = CODE_W + 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  word_t                      i_rx_word,
    input  logic                       i_rx_valid,
    input  word_t                      i_mon_word,
    output code_t                      o_data_code,
    output code_t                      o_mon_code,
    input  logic                       i_enable,
    input  logic                       i_use,
    input  code_t                      i_min_width,
    input  hsd_dll_ctl_pkg::ctl_t      i_ctl,
    output logic                       o_walk_last,
    output logic                       o_pass,
    output logic                       o_retrain,
    output code_t                      o_eye_lo,
    output code_t                      o_eye_hi,
    input  logic                       i_move_sel,
    input  hsd_dll_ctl_pkg::move_cmd_t i_move,
    output logic                       o_due,
    output logic                       o_due_down,
    output hsd_dll_ctl_pkg::distance_t o_due_distance,
    output hsd_dll_ctl_pkg::lane_cal_t o_cal
);

  import hsd_dll_ctl_pkg::*;

  localparam code_t CODE_MAX = code_t'(NUM_CODES - 1);
  localparam code_t CODE_MID = code_t'(CODES_PER_UI);
  localparam code_t DUE_LO = code_t'(DUE_DISTANCE);
  localparam code_t DUE_HI = code_t'(NUM_CODES - 1 - DUE_DISTANCE);
  localparam distance_t DISTANCE_MAX = '1;
  localparam int unsigned WIDE_W = SUM_W + 2;
  localparam code_t CODE_UI = code_t'(CODES_PER_UI);

  // Bounds of a move that gains room, on the sum of the near edges and on the
  // edge that lands near the other end
  localparam logic [SUM_W-1:0] DOWN_SUM_LIMIT = SUM_W'(NUM_CODES - 1 + CODES_PER_UI);
  localparam logic [SUM_W-1:0] UP_SUM_LIMIT = SUM_W'(NUM_CODES - 1 - CODES_PER_UI);
  localparam code_t DOWN_LO_LIMIT = code_t'(CODES_PER_UI + EDGE_GUARD);
  localparam code_t UP_HI_LIMIT = code_t'(NUM_CODES - 1 - CODES_PER_UI - EDGE_GUARD);

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Code plus a signed offset, held inside the DLL range
  function automatic code_t code_add(input code_t base, input wide_t offset);
    wide_t sum;
    sum = wide_t'(base) + offset;
    if (sum < 0) return '0;
    if (sum > wide_t'(CODE_MAX)) return CODE_MAX;
    return code_t'(sum);
  endfunction

  // --------------------------------------------------------------------------
  // Word flags
  // --------------------------------------------------------------------------
  word_t rx_r;
  word_t rx_prev_r;
  word_t mon_r;
  word_t mon_prev_r;
  logic  valid_r;
  logic  valid_prev_r;
  logic  data_miss_r;
  logic  mon_miss_r;
  logic  invalid_r;
  logic  track_phase;

  assign track_phase = (i_ctl.phase == PH_TRACK_LO) || (i_ctl.phase == PH_TRACK_HI);

  always_ff @(posedge i_clk) begin
    rx_r       <= i_rx_word;
    rx_prev_r  <= rx_r;
    mon_r      <= i_mon_word;
    mon_prev_r <= mon_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      valid_prev_r <= 1'b0;
      data_miss_r  <= 1'b1;
      mon_miss_r   <= 1'b1;
      invalid_r    <= 1'b1;
    end else begin
      valid_r      <= i_rx_valid;
      valid_prev_r <= valid_r;
      data_miss_r  <= (prbs_errors(rx_r, rx_prev_r) != '0);
      // While tracking, traffic is not PRBS, so the monitor is checked
      // against the data sampler instead of the recurrence.
      if (track_phase) begin
        mon_miss_r <= (mon_r != rx_r);
        invalid_r  <= !valid_r;
      end else begin
        mon_miss_r <= (prbs_errors(mon_r, mon_prev_r) != '0);
        invalid_r  <= !valid_r || !valid_prev_r;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Step results
  // --------------------------------------------------------------------------
  // Each sampler counts down the mismatched words it may still have in the
  // step, from the limit taken at the step's load. Counting down keeps the
  // pass terms a zero detect instead of a compare.
  limit_t data_spare_r;
  limit_t mon_spare_r;
  logic   data_fail_r;
  logic   mon_fail_r;
  logic   data_over;
  logic   mon_over;
  logic   data_pass;
  logic   mon_pass;

  assign data_over = data_miss_r && (data_spare_r == '0);
  assign mon_over  = mon_miss_r && (mon_spare_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_fail_r  <= 1'b0;
      mon_fail_r   <= 1'b0;
      data_spare_r <= '0;
      mon_spare_r  <= '0;
    end else if (i_ctl.load) begin
      data_fail_r  <= 1'b0;
      mon_fail_r   <= 1'b0;
      data_spare_r <= i_ctl.limit;
      mon_spare_r  <= i_ctl.limit;
    end else if (i_ctl.accumulate) begin
      data_fail_r <= data_fail_r || data_over || invalid_r;
      mon_fail_r  <= mon_fail_r || mon_over || invalid_r;
      if (data_miss_r && !data_over) data_spare_r <= data_spare_r - 1'b1;
      if (mon_miss_r && !mon_over) mon_spare_r <= mon_spare_r - 1'b1;
    end
  end

  assign data_pass = !(data_fail_r || data_over || invalid_r);
  assign mon_pass  = !(mon_fail_r || mon_over || invalid_r);

  // --------------------------------------------------------------------------
  // Window search
  // --------------------------------------------------------------------------
  logic              active_r;
  logic              cal_active_r;
  code_t             walk_start_r;
  code_t             walk_end_r;
  logic  [SUM_W-1:0] target_sum_r;
  code_t             data_code_r;
  code_t             mon_code_r;
  logic              finder_clear;
  logic              data_step;
  logic              mon_step;
  logic              step_last;
  code_t             bound_lo;
  code_t             bound_hi;
  code_t             mon_min_width;
  code_t             guard;
  logic              window_pass;
  logic  [SUM_W-1:0] target_sum;
  logic              data_found;
  code_t             data_lo;
  code_t             data_hi;
  logic              mon_found;
  code_t             mon_lo;
  code_t             mon_hi;
  logic              walk_last;
  logic              walk_done_r;

  assign walk_last = (data_code_r >= walk_end_r);
  assign finder_clear = i_ctl.start && (i_ctl.phase == PH_SWEEP || i_ctl.phase == PH_CAL);
  assign data_step    = i_ctl.step_end && active_r &&
      ((i_ctl.phase == PH_SWEEP) || (i_ctl.phase == PH_CAL && cal_active_r && !walk_done_r));
  assign mon_step = data_step && (i_ctl.phase == PH_CAL);
  assign step_last = (i_ctl.phase == PH_SWEEP) ? (data_code_r == CODE_MAX) : walk_last;
  assign bound_lo = (i_ctl.phase == PH_SWEEP) ? '0 : walk_start_r;
  assign bound_hi = (i_ctl.phase == PH_SWEEP) ? CODE_MAX : walk_end_r;
  assign mon_min_width = code_t'(1);
  assign guard = (i_ctl.phase == PH_SWEEP) ? code_t'(EDGE_GUARD) : '0;
  // The sweep looks for codes where either sampler passes, so the chosen
  // copy leaves both samplers room inside the DLL range.
  assign window_pass = (i_ctl.phase == PH_SWEEP) ? (data_pass || mon_pass) : data_pass;
  assign target_sum = (i_ctl.phase == PH_SWEEP) ? SUM_W'(NUM_CODES) : target_sum_r;

  hsd_dll_ctl_window u_data_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (finder_clear),
      .i_step      (data_step),
      .i_code      (data_code_r),
      .i_pass      (window_pass),
      .i_inner_pass(data_pass),
      .i_last      (step_last),
      .i_bound_lo  (bound_lo),
      .i_bound_hi  (bound_hi),
      .i_target_sum(target_sum),
      .i_min_width (i_min_width),
      .i_guard     (guard),
      .o_found     (data_found),
      .o_lo        (data_lo),
      .o_hi        (data_hi)
  );

  hsd_dll_ctl_window u_mon_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (finder_clear),
      .i_step      (mon_step),
      .i_code      (mon_code_r),
      .i_pass      (mon_pass),
      .i_inner_pass(mon_pass),
      .i_last      (step_last),
      .i_bound_lo  (bound_lo),
      .i_bound_hi  (bound_hi),
      .i_target_sum(target_sum),
      .i_min_width (mon_min_width),
      .i_guard     (guard),
      .o_found     (mon_found),
      .o_lo        (mon_lo),
      .o_hi        (mon_hi)
  );

  // --------------------------------------------------------------------------
  // Calibration walk
  // --------------------------------------------------------------------------
  // The walk covers the swept data eye plus CAL_MARGIN codes on each side, so
  // both samplers see both edges after drift and delay-line offset.

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      cal_active_r <= 1'b0;
      walk_start_r <= '0;
      walk_end_r   <= '0;
      target_sum_r <= '0;
      walk_done_r  <= 1'b0;
    end else begin
      if (i_ctl.start && i_ctl.phase == PH_SWEEP) begin
        active_r     <= i_enable;
        cal_active_r <= 1'b0;
        walk_done_r  <= 1'b0;
      end
      if (i_ctl.latch && i_ctl.phase == PH_SWEEP) begin
        cal_active_r <= active_r && data_found;
        walk_start_r <= code_add(data_lo, -wide_t'(CAL_MARGIN));
        walk_end_r   <= code_add(data_hi, wide_t'(CAL_MARGIN));
        target_sum_r <= SUM_W'(data_lo) + SUM_W'(data_hi);
        walk_done_r  <= !(active_r && data_found);
      end
      if (i_ctl.latch && i_ctl.phase == PH_CAL) walk_done_r <= !cal_active_r;
      if (data_step && i_ctl.phase == PH_CAL && walk_last) walk_done_r <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Walk choice
  // --------------------------------------------------------------------------
  // With an integer monitor offset, both sides of a walk give the same
  // data-to-monitor difference unless the eye crossed a code boundary
  // between the data and the monitor edge of one side. Drift crosses at most
  // one boundary in the two walks, so at most one of them disagrees.
  logic  agree_r;
  logic  first_good_r;
  logic  first_found_r;
  code_t first_data_lo_r;
  code_t first_data_hi_r;
  code_t first_mon_lo_r;
  code_t first_mon_hi_r;
  logic  walk_found;
  logic  take_second;
  logic  cal_found;
  code_t cal_data_lo;
  code_t cal_data_hi;
  code_t cal_mon_lo;
  code_t cal_mon_hi;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agree_r         <= 1'b0;
      first_good_r    <= 1'b0;
      first_found_r   <= 1'b0;
      first_data_lo_r <= '0;
      first_data_hi_r <= '0;
      first_mon_lo_r  <= '0;
      first_mon_hi_r  <= '0;
    end else begin
      agree_r <= (SUM_W'(data_lo) + SUM_W'(mon_hi)) == (SUM_W'(data_hi) + SUM_W'(mon_lo));
      if (i_ctl.start && i_ctl.phase == PH_SWEEP) begin
        first_good_r  <= 1'b0;
        first_found_r <= 1'b0;
      end
      if (i_ctl.latch && i_ctl.phase == PH_CAL) begin
        first_found_r   <= walk_found;
        first_good_r    <= walk_found && agree_r;
        first_data_lo_r <= data_lo;
        first_data_hi_r <= data_hi;
        first_mon_lo_r  <= mon_lo;
        first_mon_hi_r  <= mon_hi;
      end
    end
  end

  assign walk_found  = cal_active_r && data_found && mon_found;
  assign take_second = walk_found && (agree_r || !first_good_r);
  assign cal_found   = take_second || first_found_r;
  assign cal_data_lo = take_second ? data_lo : first_data_lo_r;
  assign cal_data_hi = take_second ? data_hi : first_data_hi_r;
  assign cal_mon_lo  = take_second ? mon_lo : first_mon_lo_r;
  assign cal_mon_hi  = take_second ? mon_hi : first_mon_hi_r;

  // The lean starts toward the drift between the sweep and calibration, and
  // a half-way centre is rounded toward it
  logic [SUM_W-1:0] cal_sum;
  logic             cal_lean;

  assign cal_sum = SUM_W'(cal_data_lo) + SUM_W'(cal_data_hi);
  assign cal_lean = cal_sum > target_sum_r;

  assign o_walk_last = walk_done_r || walk_last || !cal_active_r;

  // --------------------------------------------------------------------------
  // Tracking walks
  // --------------------------------------------------------------------------
  logic  lo_fail_seen_r;
  code_t lo_fail_code_r;
  logic  hi_fail_seen_r;
  code_t hi_fail_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lo_fail_seen_r <= 1'b0;
      lo_fail_code_r <= '0;
      hi_fail_seen_r <= 1'b0;
      hi_fail_code_r <= '0;
    end else if (i_ctl.start && i_ctl.phase == PH_TRACK_LO) begin
      lo_fail_seen_r <= 1'b0;
      hi_fail_seen_r <= 1'b0;
    end else if (i_ctl.step_end && !mon_pass) begin
      if (i_ctl.phase == PH_TRACK_LO) begin
        lo_fail_seen_r <= 1'b1;
        lo_fail_code_r <= mon_code_r;
      end
      if (i_ctl.phase == PH_TRACK_HI && !hi_fail_seen_r) begin
        hi_fail_seen_r <= 1'b1;
        hi_fail_code_r <= mon_code_r;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Trained and tracked eye
  // --------------------------------------------------------------------------
  // Calibration keeps the data eye and the monitor eye measured in the same
  // pass. Tracking moves the data target by the monitor's drift since then.
  logic  pass_r;
  code_t cal_data_lo_r;
  code_t cal_data_hi_r;
  code_t cal_mon_lo_r;
  code_t cal_mon_hi_r;
  code_t mon_lo_r;
  code_t mon_hi_r;
  code_t eye_lo_r;
  code_t eye_hi_r;
  wide_t target2_r;
  wide_t last_target_r;
  logic  lean_up_r;
  logic  lean_up;
  logic  step_up;
  logic  step_down;
  logic  lost_r;
  logic  at_end_r;
  logic  low_near_r;
  logic  high_near_r;
  logic  retrain_r;
  logic  due_r;
  logic  due_down_r;
  logic  low_near;
  logic  high_near;
  logic  at_end;
  code_t mon_centre;
  code_t new_lo;
  code_t new_hi;
  wide_t drift_lo;
  wide_t drift_hi;
  code_t est_lo;
  code_t est_hi;
  wide_t twice_code;

  assign new_lo = lo_fail_seen_r ? code_add(
      lo_fail_code_r, wide_t'(1)
  ) : code_add(
      mon_lo_r, -wide_t'(TRACK_SPAN)
  );
  assign new_hi = hi_fail_seen_r ? code_add(
      hi_fail_code_r, -wide_t'(1)
  ) : code_add(
      mon_hi_r, wide_t'(TRACK_SPAN)
  );

  assign drift_lo = wide_t'(mon_lo_r) - wide_t'(cal_mon_lo_r);
  assign drift_hi = wide_t'(mon_hi_r) - wide_t'(cal_mon_hi_r);
  assign est_lo = code_add(cal_data_lo_r, drift_lo);
  assign est_hi = code_add(cal_data_hi_r, drift_hi);
  assign twice_code = wide_t'({data_code_r, 1'b0});

  // Data step. The code goes to the whole code nearest the target. A target
  // half-way between two codes keeps the code on the side toward which the
  // target last moved, which follows a steady drift and never dithers.
  wide_t target_offset;

  assign target_offset = target2_r - twice_code;
  assign lean_up = (target2_r > last_target_r) || ((target2_r == last_target_r) && lean_up_r);
  assign step_up = (target_offset > wide_t'(1) || (target_offset == wide_t'(1) && lean_up)) &&
      (data_code_r != CODE_MAX);
  assign step_down = (target_offset < -wide_t'(1) || (target_offset == -wide_t'(1) && !lean_up)) &&
      (data_code_r != '0);
  assign mon_centre = code_t'((SUM_W'(mon_lo_r) + SUM_W'(mon_hi_r)) >> 1);

  // Range ends and guards after an update
  assign low_near = low_near_r || (eye_lo_r <= DUE_LO);
  assign high_near = high_near_r || (eye_hi_r >= DUE_HI);
  assign at_end = at_end_r || (eye_lo_r == '0) || (eye_hi_r == CODE_MAX);

  // Near edges, the worse of the two samplers on each side. A move is made
  // only when the copy's near edge lands farther from its range end than the
  // near edge is now, and clear of the copy check's guard. Without this a
  // wide eye moves back and forth between its copies.
  code_t             near_lo;
  code_t             near_hi;
  logic  [SUM_W-1:0] near_sum;
  logic              down_gains;
  logic              up_gains;

  assign near_lo = (mon_lo_r < eye_lo_r) ? mon_lo_r : eye_lo_r;
  assign near_hi = (mon_hi_r > eye_hi_r) ? mon_hi_r : eye_hi_r;
  assign near_sum = SUM_W'(near_lo) + SUM_W'(near_hi);
  assign down_gains = (near_sum > DOWN_SUM_LIMIT) && (near_lo > DOWN_LO_LIMIT);
  assign up_gains = (near_sum < UP_SUM_LIMIT) && (near_hi < UP_HI_LIMIT);

  // Distance of the near edge to its range end, clipped to the width that
  // the move unit compares
  function automatic distance_t clip_distance(input code_t distance);
    return (distance > code_t'(DISTANCE_MAX)) ? DISTANCE_MAX : distance_t'(distance);
  endfunction

  distance_t distance_r;
  distance_t low_distance;
  distance_t high_distance;

  assign low_distance  = clip_distance(near_lo);
  assign high_distance = clip_distance(CODE_MAX - near_hi);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r        <= 1'b0;
      data_code_r   <= CODE_MID;
      mon_code_r    <= CODE_MID;
      cal_data_lo_r <= '0;
      cal_data_hi_r <= '0;
      cal_mon_lo_r  <= '0;
      cal_mon_hi_r  <= '0;
      mon_lo_r      <= '0;
      mon_hi_r      <= '0;
      eye_lo_r      <= '0;
      eye_hi_r      <= '0;
      target2_r     <= '0;
      last_target_r <= '0;
      lean_up_r     <= 1'b0;
      lost_r        <= 1'b0;
      at_end_r      <= 1'b0;
      low_near_r    <= 1'b0;
      high_near_r   <= 1'b0;
      retrain_r     <= 1'b0;
      due_r         <= 1'b0;
      due_down_r    <= 1'b0;
      distance_r    <= '0;
    end else begin
      retrain_r <= 1'b0;

      // Eye-copy move of this lane
      if (i_move_sel) begin
        if (i_move.mon_load) mon_code_r <= i_move.mon_code;
        if (i_move.restore) mon_code_r <= mon_centre;
        // Toggling bit 6 is the jump of one UI either way: a move down only
        // starts from a code of 64 or above, and a move up from one below.
        if (i_move.flip) data_code_r <= data_code_r ^ CODE_UI;
        if (i_move.commit) begin
          cal_data_lo_r <= i_move.cal_lo;
          cal_data_hi_r <= i_move.cal_hi;
          cal_mon_lo_r  <= i_move.copy_lo;
          cal_mon_hi_r  <= i_move.copy_hi;
          mon_lo_r      <= i_move.copy_lo;
          mon_hi_r      <= i_move.copy_hi;
          eye_lo_r      <= i_move.cal_lo;
          eye_hi_r      <= i_move.cal_hi;
          target2_r     <= wide_t'(i_move.cal_lo) + wide_t'(i_move.cal_hi);
        end
      end

      // Codes for the next step
      if (i_ctl.load) begin
        case (i_ctl.phase)
          PH_SWEEP: begin
            data_code_r <= i_ctl.index;
            mon_code_r  <= i_ctl.index;
          end
          PH_CAL: begin
            if (cal_active_r && (i_ctl.start || (!walk_done_r && !walk_last))) begin
              data_code_r <= code_add(walk_start_r, wide_t'(i_ctl.index));
              mon_code_r  <= code_add(walk_start_r, wide_t'(i_ctl.index));
            end
          end
          PH_TRACK_LO: begin
            if (pass_r) begin
              mon_code_r <= code_add(mon_lo_r, wide_t'(i_ctl.index) - wide_t'(TRACK_SPAN));
            end
          end
          PH_TRACK_HI: begin
            if (pass_r) begin
              mon_code_r <= code_add(mon_hi_r, wide_t'(i_ctl.index) - wide_t'(TRACK_SPAN));
            end
          end
          default: ;
        endcase
      end

      // An update stopped by idle parks the monitor at its last centre
      if (i_ctl.track_stop && pass_r) mon_code_r <= mon_centre;

      if (i_ctl.start && i_ctl.phase == PH_SWEEP) begin
        pass_r   <= 1'b0;
        eye_lo_r <= '0;
        eye_hi_r <= '0;
      end

      // End of calibration
      if (i_ctl.finish && i_ctl.phase == PH_CAL) begin
        if (cal_found) begin
          pass_r        <= 1'b1;
          data_code_r   <= code_t'((cal_sum + SUM_W'(cal_lean)) >> 1);
          mon_code_r    <= code_t'((SUM_W'(cal_mon_lo) + SUM_W'(cal_mon_hi)) >> 1);
          cal_data_lo_r <= cal_data_lo;
          cal_data_hi_r <= cal_data_hi;
          cal_mon_lo_r  <= cal_mon_lo;
          cal_mon_hi_r  <= cal_mon_hi;
          mon_lo_r      <= cal_mon_lo;
          mon_hi_r      <= cal_mon_hi;
          eye_lo_r      <= cal_data_lo;
          eye_hi_r      <= cal_data_hi;
          target2_r     <= wide_t'(cal_data_lo) + wide_t'(cal_data_hi);
          lean_up_r     <= cal_lean;
        end else begin
          pass_r      <= 1'b0;
          data_code_r <= CODE_MID;
          mon_code_r  <= CODE_MID;
        end
      end

      // End of a tracking update: new edges, then estimates, then the step
      if (pass_r) begin
        if (i_ctl.finish && i_ctl.phase == PH_TRACK_HI) begin
          mon_lo_r <= new_lo;
          mon_hi_r <= new_hi;
        end
        if (i_ctl.settle && i_ctl.phase == PH_TRACK_HI) begin
          eye_lo_r      <= est_lo;
          eye_hi_r      <= est_hi;
          last_target_r <= target2_r;
          target2_r     <= wide_t'(cal_data_lo_r) + wide_t'(cal_data_hi_r) + drift_lo + drift_hi;
          lost_r        <= mon_lo_r > mon_hi_r;
          at_end_r      <= (mon_lo_r == '0) || (mon_hi_r == CODE_MAX);
          low_near_r    <= mon_lo_r <= DUE_LO;
          high_near_r   <= mon_hi_r >= DUE_HI;
          mon_code_r    <= mon_centre;
        end
        if (i_ctl.apply && i_ctl.phase == PH_TRACK_HI) begin
          // An edge within the due distance asks for a move that gains room.
          // An edge at the range end, a lost eye, or both sides due at once
          // is retrained, but only once the link is up.
          retrain_r <= !i_ctl.due_clear && i_use && (lost_r || at_end || (low_near && high_near));
          due_r <= i_use && !(lost_r || at_end) && (low_near != high_near) &&
              (high_near ? down_gains : up_gains);
          due_down_r <= high_near;
          distance_r <= high_near ? high_distance : low_distance;
          lean_up_r <= lean_up;
          if (step_up) data_code_r <= data_code_r + 1'b1;
          else if (step_down) data_code_r <= data_code_r - 1'b1;
        end
      end

      // The clear wins over an update that ends in the same cycle, so the
      // flag is never set while tracking is off or the lane is out of use.
      if (i_move_sel || i_ctl.due_clear || !i_use) due_r <= 1'b0;
    end
  end

  assign o_data_code       = data_code_r;
  assign o_mon_code        = mon_code_r;
  assign o_pass            = pass_r;
  assign o_retrain         = retrain_r;
  assign o_eye_lo          = eye_lo_r;
  assign o_eye_hi          = eye_hi_r;
  assign o_due             = due_r;
  assign o_due_down        = due_down_r;
  assign o_due_distance    = distance_r;

  assign o_cal.data_code   = data_code_r;
  assign o_cal.mon_lo      = mon_lo_r;
  assign o_cal.mon_hi      = mon_hi_r;
  assign o_cal.cal_data_lo = cal_data_lo_r;
  assign o_cal.cal_data_hi = cal_data_hi_r;
  assign o_cal.cal_mon_lo  = cal_mon_lo_r;
  assign o_cal.cal_mon_hi  = cal_mon_hi_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_step_one_code: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    pass_r && $past(pass_r) && track_phase && !i_move_sel && !$past(i_move_sel) |->
      code_t'(data_code_r - $past(data_code_r)) inside {code_t'(0), code_t'(1), '1})
    else $error("hsd_dll_ctl_lane: data code moved by more than one while tracking");
  a_pass_has_eye: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    pass_r |-> cal_data_lo_r <= cal_data_hi_r)
    else $error("hsd_dll_ctl_lane: passed lane without an eye");
  a_nearest_code: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    pass_r && i_ctl.apply && i_ctl.phase == PH_TRACK_HI &&
      target_offset >= -wide_t'(2) && target_offset <= wide_t'(2) &&
      data_code_r != '0 && data_code_r != CODE_MAX |=>
      target2_r - twice_code >= -wide_t'(1) && target2_r - twice_code <= wide_t'(1))
    else $error("hsd_dll_ctl_lane: data code not at the nearest code to its target");
  a_tie_lean: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    pass_r && i_ctl.apply && i_ctl.phase == PH_TRACK_HI &&
      target_offset >= -wide_t'(2) && target_offset <= wide_t'(2) &&
      data_code_r != '0 && data_code_r != CODE_MAX |=>
      (target2_r - twice_code != wide_t'(1) || !lean_up_r) &&
      (target2_r - twice_code != -wide_t'(1) || lean_up_r))
    else $error("hsd_dll_ctl_lane: half-way target not held on its lean side");
  a_walk_choice: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_ctl.finish && i_ctl.phase == PH_CAL && (first_good_r || (walk_found && agree_r)) |=>
      pass_r && (SUM_W'(cal_data_lo_r) + SUM_W'(cal_mon_hi_r)) ==
        (SUM_W'(cal_data_hi_r) + SUM_W'(cal_mon_lo_r)))
    else $error("hsd_dll_ctl_lane: calibration kept a walk whose sides disagree");
  a_no_retrain_before_link: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_ctl.due_clear |=> !retrain_r)
    else $error("hsd_dll_ctl_lane: retrain request while tracking is off");
  a_unused_quiet: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !i_use |=> !due_r && !retrain_r)
    else $error("hsd_dll_ctl_lane: due flag or retrain request of a lane out of use");
  a_no_move_in_update: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    track_phase |-> !i_move_sel)
    else $error("hsd_dll_ctl_lane: lane selected for a move during a tracking update");
  // verilog_format: on
`endif

endmodule
