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
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  word_t                 i_rx_word,
    input  logic                  i_rx_valid,
    input  word_t                 i_mon_word,
    output code_t                 o_data_code,
    output code_t                 o_mon_code,
    input  logic                  i_enable,
    input  code_t                 i_min_width,
    input  hsd_dll_ctl_pkg::ctl_t i_ctl,
    output logic                  o_walk_last,
    output logic                  o_pass,
    output logic                  o_retrain,
    output code_t                 o_eye_lo,
    output code_t                 o_eye_hi
);

  import hsd_dll_ctl_pkg::*;

  localparam code_t CODE_MAX = code_t'(NUM_CODES - 1);
  localparam code_t CODE_MID = code_t'(CODES_PER_UI);
  localparam code_t GUARD_LO = code_t'(EDGE_GUARD);
  localparam code_t GUARD_HI = code_t'(NUM_CODES - 1 - EDGE_GUARD);
  localparam int unsigned WIDE_W = SUM_W + 2;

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
  // Error flags
  // --------------------------------------------------------------------------
  word_t rx_r;
  word_t rx_prev_r;
  word_t mon_r;
  word_t mon_prev_r;
  logic  valid_r;
  logic  valid_prev_r;
  logic  data_err_r;
  logic  mon_err_r;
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
      data_err_r   <= 1'b1;
      mon_err_r    <= 1'b1;
    end else begin
      valid_r      <= i_rx_valid;
      valid_prev_r <= valid_r;
      data_err_r   <= (prbs_errors(rx_r, rx_prev_r) != '0) || !valid_r || !valid_prev_r;
      // While tracking, traffic is not PRBS, so the monitor is checked
      // against the data sampler instead of the recurrence.
      if (track_phase) mon_err_r <= (mon_r != rx_r) || !valid_r;
      else mon_err_r <= (prbs_errors(mon_r, mon_prev_r) != '0) || !valid_r || !valid_prev_r;
    end
  end

  // --------------------------------------------------------------------------
  // Step results
  // --------------------------------------------------------------------------
  logic data_fail_r;
  logic mon_fail_r;
  logic data_pass;
  logic mon_pass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctl.load) begin
      data_fail_r <= 1'b0;
      mon_fail_r  <= 1'b0;
    end else if (i_ctl.accumulate) begin
      data_fail_r <= data_fail_r || data_err_r;
      mon_fail_r  <= mon_fail_r || mon_err_r;
    end
  end

  assign data_pass = !(data_fail_r || data_err_r);
  assign mon_pass  = !(mon_fail_r || mon_err_r);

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
      if (i_ctl.latch) begin
        cal_active_r <= active_r && data_found;
        walk_start_r <= code_add(data_lo, -wide_t'(CAL_MARGIN));
        walk_end_r   <= code_add(data_hi, wide_t'(CAL_MARGIN));
        target_sum_r <= SUM_W'(data_lo) + SUM_W'(data_hi);
        walk_done_r  <= !(active_r && data_found);
      end
      if (data_step && i_ctl.phase == PH_CAL && walk_last) walk_done_r <= 1'b1;
    end
  end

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
  logic  near_end_r;
  logic  retrain_r;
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
      near_end_r    <= 1'b0;
      retrain_r     <= 1'b0;
    end else begin
      retrain_r <= 1'b0;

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

      if (i_ctl.start && i_ctl.phase == PH_SWEEP) begin
        pass_r   <= 1'b0;
        eye_lo_r <= '0;
        eye_hi_r <= '0;
      end

      // End of calibration
      if (i_ctl.finish && i_ctl.phase == PH_CAL) begin
        if (cal_active_r && data_found && mon_found) begin
          pass_r        <= 1'b1;
          data_code_r   <= code_t'((SUM_W'(data_lo) + SUM_W'(data_hi)) >> 1);
          mon_code_r    <= code_t'((SUM_W'(mon_lo) + SUM_W'(mon_hi)) >> 1);
          cal_data_lo_r <= data_lo;
          cal_data_hi_r <= data_hi;
          cal_mon_lo_r  <= mon_lo;
          cal_mon_hi_r  <= mon_hi;
          mon_lo_r      <= mon_lo;
          mon_hi_r      <= mon_hi;
          eye_lo_r      <= data_lo;
          eye_hi_r      <= data_hi;
          target2_r     <= wide_t'(data_lo) + wide_t'(data_hi);
        end else begin
          pass_r      <= 1'b0;
          data_code_r <= CODE_MID;
          mon_code_r  <= CODE_MID;
        end
      end

      // End of a tracking update: new edges, then estimates, then the move
      if (pass_r) begin
        if (i_ctl.finish && i_ctl.phase == PH_TRACK_HI) begin
          mon_lo_r <= new_lo;
          mon_hi_r <= new_hi;
        end
        if (i_ctl.settle && i_ctl.phase == PH_TRACK_HI) begin
          eye_lo_r   <= est_lo;
          eye_hi_r   <= est_hi;
          target2_r  <= wide_t'(cal_data_lo_r) + wide_t'(cal_data_hi_r) + drift_lo + drift_hi;
          near_end_r <= (mon_lo_r <= GUARD_LO) || (mon_hi_r >= GUARD_HI) || (mon_lo_r > mon_hi_r);
          mon_code_r <= code_t'((SUM_W'(mon_lo_r) + SUM_W'(mon_hi_r)) >> 1);
        end
        if (i_ctl.apply && i_ctl.phase == PH_TRACK_HI) begin
          retrain_r <= near_end_r || (eye_lo_r <= GUARD_LO) || (eye_hi_r >= GUARD_HI);
          if (target2_r > twice_code + 1 && data_code_r != CODE_MAX) begin
            data_code_r <= data_code_r + 1'b1;
          end else if (target2_r < twice_code - 1 && data_code_r != '0) begin
            data_code_r <= data_code_r - 1'b1;
          end
        end
      end
    end
  end

  assign o_data_code = data_code_r;
  assign o_mon_code  = mon_code_r;
  assign o_pass      = pass_r;
  assign o_retrain   = retrain_r;
  assign o_eye_lo    = eye_lo_r;
  assign o_eye_hi    = eye_hi_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_step_one_code: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_r && $past(pass_r) && track_phase |->
      code_t'(data_code_r - $past(data_code_r)) inside {code_t'(0), code_t'(1), '1})
    else $error("hsd_dll_ctl_lane: data code moved by more than one while tracking");
  a_pass_has_eye: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_r |-> cal_data_lo_r <= cal_data_hi_r)
    else $error("hsd_dll_ctl_lane: passed lane without an eye");
  // verilog_format: on
`endif

endmodule
