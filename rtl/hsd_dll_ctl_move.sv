// ============================================================================
// hsd_dll_ctl_move.sv : eye-copy move of one lane at a time
// ============================================================================

module hsd_dll_ctl_move
  import hsd_pkg::*;
  import hsd_dll_ctl_pkg::*;
#(
    parameter int unsigned EDGE_GUARD   = 2,
    parameter int unsigned TRACK_SPAN   = 3,
    parameter int unsigned SETTLE_WORDS = 8,
    parameter int unsigned WALK_WORDS   = 16,
    parameter int unsigned CHECK_WORDS  = 64
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  phy_words_t    i_rx_word,
    input  phy_mask_t     i_rx_valid,
    input  phy_words_t    i_mon_word,
    input  code_t         i_min_width,
    input  limit_t        i_limit,
    input  logic          i_track_en,
    input  logic          i_sweep_start,
    input  logic          i_due_clear,
    input  logic          i_idle,
    input  phy_mask_t     i_lane_retrain,
    input  phy_mask_t     i_due,
    input  phy_mask_t     i_due_down,
    input  phy_distance_t i_distance,
    input  phy_cal_t      i_cal,
    input  phy_mask_t     i_room_down,
    input  phy_mask_t     i_room_up,
    output phy_mask_t     o_sel,
    output move_cmd_t     o_cmd,
    output logic          o_retrain_req,
    output logic          o_retrain_move,
    output phy_mask_t     o_done,
    output phy_mask_t     o_fail,
    output logic          o_active,
    output lane_idx_t     o_lane,
    output logic          o_down,
    output logic          o_to_mon,
    output logic          o_to_data,
    output logic          o_commit
);

  localparam int unsigned WALK_STEPS = 2 * TRACK_SPAN + 1;
  localparam int unsigned STEPS = 2 * WALK_STEPS;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned RESTORE_CYCLES = CODE_LATENCY + SETTLE_WORDS;
  localparam int unsigned VERIFY_SETTLE = RESTORE_CYCLES + MOVE_ERR_DELAY;
  localparam int unsigned COUNT_W = $clog2(VERIFY_SETTLE + CHECK_WORDS);
  localparam int unsigned WIDE_W = CODE_W + 3;
  localparam code_t CODE_MAX = code_t'(NUM_CODES - 1);
  localparam code_t GUARD_LO = code_t'(EDGE_GUARD);
  localparam code_t GUARD_HI = code_t'(NUM_CODES - 1 - EDGE_GUARD);

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [3:0] {
    MV_IDLE    = 4'd0,
    MV_CAPTURE = 4'd1,
    MV_PREP    = 4'd2,
    MV_LOAD    = 4'd3,
    MV_WALK    = 4'd4,
    MV_EDGES   = 4'd5,
    MV_JUDGE   = 4'd6,
    MV_PARK    = 4'd7,
    MV_SWITCH  = 4'd8,
    MV_VERIFY  = 4'd9,
    MV_RESTORE = 4'd10,
    MV_RETURN  = 4'd11,
    MV_FAIL    = 4'd12
  } move_state_e;

  function automatic code_t code_clip(input wide_t value);
    if (value < 0) return '0;
    if (value > wide_t'(CODE_MAX)) return CODE_MAX;
    return code_t'(value);
  endfunction

  // --------------------------------------------------------------------------
  // Moving lane words
  // --------------------------------------------------------------------------
  lane_idx_t lane_r;
  logic      down_r;
  logic      same_r;
  word_t     rx_r;
  word_t     rx_prev_r;
  logic      rx_prev_msb_r;
  word_t     mon_r;
  word_t     mon_prev_r;
  logic      valid_r;
  logic      valid_prev_r;
  logic      valid_prev2_r;
  word_t     expect_word;
  logic      expect_valid;
  logic      miss_r;
  logic      invalid_r;

  phy_mask_t sel_r;
  word_t     rx_sel;
  word_t     mon_sel;

  always_comb begin
    rx_sel  = '0;
    mon_sel = '0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      rx_sel |= i_rx_word[p] & {WORD_W{sel_r[p]}};
      mon_sel |= i_mon_word[p] & {WORD_W{sel_r[p]}};
    end
  end

  always_ff @(posedge i_clk) begin
    rx_r          <= rx_sel;
    rx_prev_r     <= rx_r;
    rx_prev_msb_r <= rx_prev_r[WORD_W-1];
    mon_r         <= mon_sel;
    mon_prev_r    <= mon_r;
  end

  // At the copy below, monitor bit i carries data bit i - 1, and at the copy
  // above it carries data bit i + 1. The compare after the jump is direct.
  always_comb begin
    if (same_r) begin
      expect_word  = rx_prev_r;
      expect_valid = valid_prev_r;
    end else if (down_r) begin
      expect_word  = {rx_prev_r[WORD_W-2:0], rx_prev_msb_r};
      expect_valid = valid_prev_r && valid_prev2_r;
    end else begin
      expect_word  = {rx_r[0], rx_prev_r[WORD_W-1:1]};
      expect_valid = valid_r && valid_prev_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= 1'b0;
      valid_prev_r  <= 1'b0;
      valid_prev2_r <= 1'b0;
      miss_r        <= 1'b1;
      invalid_r     <= 1'b1;
    end else begin
      valid_r       <= |(i_rx_valid & sel_r);
      valid_prev_r  <= valid_r;
      valid_prev2_r <= valid_prev_r;
      miss_r        <= (mon_prev_r != expect_word);
      invalid_r     <= !expect_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Next lane
  // --------------------------------------------------------------------------
  // The due lane nearest its range end, lowest-numbered on a tie. A two-stage
  // tree finds it: six lanes per group in the first stage and the three group
  // winners in the second. A lane that is not due carries the largest key.
  localparam int unsigned GROUPS = 3;
  localparam int unsigned GROUP_LANES = NUM_PHY_LANES / GROUPS;
  localparam int unsigned KEY_W = DISTANCE_W + 1;
  // Cycles from stable due flags to a valid pick
  localparam int unsigned PICK_LATENCY = 2;

  typedef struct packed {
    logic [KEY_W-1:0] key;
    lane_idx_t        lane;
  } candidate_t;

  function automatic candidate_t nearer(input candidate_t low, input candidate_t high);
    return (high.key < low.key) ? high : low;
  endfunction

  candidate_t                              lane_candidate[NUM_PHY_LANES];
  candidate_t                              group_best    [       GROUPS];
  candidate_t                              group_r       [       GROUPS];
  candidate_t                              best;
  candidate_t                              best_r;
  logic       [$clog2(PICK_LATENCY+1)-1:0] settle_r;
  logic                                    pick_ready;
  lane_idx_t                               pick;
  phy_mask_t                               pick_mask;

  always_comb begin
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      lane_candidate[p].key  = {!i_due[p], i_distance[p]};
      lane_candidate[p].lane = lane_idx_t'(p);
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      candidate_t pair_best[GROUP_LANES/2];
      for (int k = 0; k < GROUP_LANES / 2; k++) begin
        pair_best[k] =
            nearer(lane_candidate[g*GROUP_LANES+2*k], lane_candidate[g*GROUP_LANES+2*k+1]);
      end
      group_best[g] = nearer(nearer(pair_best[0], pair_best[1]), pair_best[2]);
    end
    best = nearer(nearer(group_r[0], group_r[1]), group_r[2]);
  end

  always_ff @(posedge i_clk) begin
    group_r <= group_best;
    best_r  <= best;
  end

  assign pick      = best_r.lane;
  assign pick_mask = phy_mask_t'(1) << best_r.lane;

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  move_state_e               state_r;
  move_state_e               state_nxt;
  logic        [COUNT_W-1:0] count_r;
  logic        [COUNT_W-1:0] count_nxt;
  logic        [ STEP_W-1:0] step_r;
  logic                      failed_r;
  limit_t                    spare_r;
  logic                      over;
  logic                      judged;
  logic                      step_fail;
  logic                      jumped_r;
  logic                      room_r;
  logic                      cut;
  logic                      check_end;
  lane_cal_t                 start_cal_r;
  wide_t                     base_lo_r;
  wide_t                     base_hi_r;
  code_t                     code_r;
  logic                      lo_fail_seen_r;
  code_t                     lo_fail_code_r;
  logic                      lo_last_pass_r;
  logic                      hi_fail_seen_r;
  code_t                     hi_fail_code_r;
  logic                      hi_first_pass_r;
  wide_t                     copy_lo_r;
  wide_t                     copy_hi_r;
  wide_t                     cal_lo_r;
  wide_t                     cal_hi_r;
  logic                      usable;
  logic                      to_mon_r;
  logic                      to_data_r;
  logic                      commit_r;
  logic                      fail_retrain_r;
  phy_mask_t                 done_r;
  phy_mask_t                 fail_r;

  assign cut = !i_track_en || i_sweep_start;
  assign over = miss_r && (spare_r == '0);
  assign step_fail = failed_r || over || invalid_r;

  // Due flags and distances change only in an update, at a move start or
  // with tracking off, so after PICK_LATENCY cycles of a free unit the pick
  // reflects the flags of the current cycle.
  logic pick_free;
  logic retrain_any;
  logic retrain_r;
  logic retrain_move_r;
  logic retrain_held_r;

  // A retrain request bars move starts until tracking stops or a sweep
  // starts. The request of the next cycle is taken before its register, so
  // that no move starts in the cycle of the request either.
  assign retrain_any = (|i_lane_retrain) || fail_retrain_r;
  assign pick_free = (state_r == MV_IDLE) && i_track_en && !i_sweep_start && i_idle &&
      !retrain_any && !retrain_r && !retrain_held_r;
  assign pick_ready = pick_free && (settle_r == PICK_LATENCY[$bits(settle_r)-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !pick_free) begin
      settle_r <= '0;
    end else if (!pick_ready) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  always_comb begin
    case (state_r)
      MV_WALK: check_end = (count_r == COUNT_W'(SETTLE_WORDS + WALK_WORDS - 1));
      MV_PARK: check_end = (count_r == COUNT_W'(SETTLE_WORDS + CHECK_WORDS - 1));
      default: check_end = (count_r == COUNT_W'(VERIFY_SETTLE + CHECK_WORDS - 1));
    endcase
  end

  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r + 1'b1;

    case (state_r)
      MV_IDLE: begin
        if (pick_ready && best_r.key[KEY_W-1] == 1'b0) state_nxt = MV_CAPTURE;
      end
      MV_CAPTURE: state_nxt = room_r ? MV_PREP : MV_FAIL;
      MV_PREP:    state_nxt = MV_LOAD;
      MV_LOAD: begin
        state_nxt = MV_WALK;
        count_nxt = '0;
      end
      MV_WALK: begin
        if (check_end) state_nxt = (step_r == STEP_W'(STEPS - 1)) ? MV_EDGES : MV_LOAD;
      end
      MV_EDGES:   state_nxt = MV_JUDGE;
      MV_JUDGE: begin
        state_nxt = usable ? MV_PARK : MV_FAIL;
        count_nxt = '0;
      end
      MV_PARK: begin
        if (check_end) state_nxt = step_fail ? MV_FAIL : MV_SWITCH;
      end
      MV_SWITCH: begin
        state_nxt = MV_VERIFY;
        count_nxt = '0;
      end
      MV_VERIFY: begin
        if (check_end) begin
          state_nxt = step_fail ? MV_RESTORE : MV_RETURN;
          count_nxt = '0;
        end
      end
      MV_RESTORE: begin
        if (count_r == COUNT_W'(RESTORE_CYCLES - 1)) state_nxt = MV_RETURN;
      end
      MV_RETURN:  state_nxt = MV_IDLE;
      MV_FAIL:    state_nxt = MV_IDLE;
      default:    state_nxt = MV_IDLE;
    endcase

    if (state_r != MV_IDLE && cut) state_nxt = MV_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= MV_IDLE;
      count_r  <= '0;
      step_r   <= '0;
      lane_r   <= '0;
      down_r   <= 1'b0;
      room_r   <= 1'b0;
      same_r   <= 1'b0;
      jumped_r <= 1'b0;
      sel_r    <= '0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      if (state_r == MV_IDLE && state_nxt == MV_CAPTURE) begin
        lane_r <= pick;
        down_r <= |(i_due_down & pick_mask);
        // The aligner drops a lane's room while it moves, so room is taken
        // before the move starts.
        room_r <= (|(i_due_down & pick_mask)) ? |(i_room_down & pick_mask) :
            |(i_room_up & pick_mask);
        sel_r <= pick_mask;
        step_r <= '0;
      end
      if (state_nxt == MV_IDLE) sel_r <= '0;
      if (state_r == MV_WALK && check_end) step_r <= step_r + 1'b1;
      same_r <= (state_nxt == MV_VERIFY);
      if (state_r == MV_SWITCH) jumped_r <= 1'b1;
      if (state_nxt == MV_IDLE || state_r == MV_RESTORE) jumped_r <= 1'b0;
    end
  end

  // Step results, with the limit taken as each step starts
  assign judged = ((state_r == MV_WALK || state_r == MV_PARK) &&
                   count_r >= COUNT_W'(SETTLE_WORDS)) ||
      (state_r == MV_VERIFY && count_r >= COUNT_W'(VERIFY_SETTLE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= 1'b0;
      spare_r  <= '0;
    end else if (count_r == '0) begin
      failed_r <= 1'b0;
      spare_r  <= i_limit;
    end else if (judged) begin
      failed_r <= failed_r || over || invalid_r;
      if (miss_r && !over) spare_r <= spare_r - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Copy walk
  // --------------------------------------------------------------------------
  // The copy's edges are expected one UI from the monitor's last measured
  // edges, and each is walked over the same span as a tracking update.
  lane_cal_t cal_sel;
  wide_t     ui;
  wide_t     walk_code;
  code_t     park_code;
  code_t     load_code;

  always_comb begin
    cal_sel = '0;
    for (int p = 0; p < NUM_PHY_LANES; p++) cal_sel |= i_cal[p] & {$bits(lane_cal_t) {sel_r[p]}};
  end

  assign ui = down_r ? -wide_t'(CODES_PER_UI) : wide_t'(CODES_PER_UI);
  assign walk_code = ((step_r < STEP_W'(WALK_STEPS)) ? base_lo_r + wide_t'(step_r) :
                      base_hi_r + wide_t'(step_r) - wide_t'(WALK_STEPS)) - wide_t'(TRACK_SPAN);
  assign park_code = code_t'((copy_lo_r + copy_hi_r) >>> 1);
  assign load_code = (state_r == MV_JUDGE) ? park_code : code_clip(walk_code);

  always_ff @(posedge i_clk) begin
    if (state_r == MV_CAPTURE) start_cal_r <= cal_sel;
    if (state_r == MV_PREP) begin
      base_lo_r <= wide_t'(start_cal_r.mon_lo) + ui;
      base_hi_r <= wide_t'(start_cal_r.mon_hi) + ui;
    end
    if (state_r == MV_LOAD) code_r <= load_code;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == MV_PREP) begin
      lo_fail_seen_r  <= 1'b0;
      lo_fail_code_r  <= '0;
      lo_last_pass_r  <= 1'b0;
      hi_fail_seen_r  <= 1'b0;
      hi_fail_code_r  <= '0;
      hi_first_pass_r <= 1'b0;
    end else if (state_r == MV_WALK && check_end) begin
      if (step_r < STEP_W'(WALK_STEPS)) begin
        if (step_fail) begin
          lo_fail_seen_r <= 1'b1;
          lo_fail_code_r <= code_r;
        end
        if (step_r == STEP_W'(WALK_STEPS - 1)) lo_last_pass_r <= !step_fail;
      end else begin
        if (step_fail && !hi_fail_seen_r) begin
          hi_fail_seen_r <= 1'b1;
          hi_fail_code_r <= code_r;
        end
        if (step_r == STEP_W'(WALK_STEPS)) hi_first_pass_r <= !step_fail;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Copy check
  // --------------------------------------------------------------------------
  // The data calibration is rebased on the copy: it moves by one UI plus the
  // monitor's drift since calibration, which gives the same later targets as
  // moving both calibrations by one UI.
  logic  edges_seen_r;
  wide_t width;

  assign width = copy_hi_r - copy_lo_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (state_r == MV_EDGES) begin
      edges_seen_r <= lo_fail_seen_r && lo_last_pass_r && hi_fail_seen_r && hi_first_pass_r;
      copy_lo_r <= wide_t'(lo_fail_code_r) + 1'b1;
      copy_hi_r <= wide_t'(hi_fail_code_r) - 1'b1;
      cal_lo_r     <= wide_t'(start_cal_r.cal_data_lo) + wide_t'(lo_fail_code_r) + 1'b1 -
          wide_t'(start_cal_r.cal_mon_lo);
      cal_hi_r     <= wide_t'(start_cal_r.cal_data_hi) + wide_t'(hi_fail_code_r) - 1'b1 -
          wide_t'(start_cal_r.cal_mon_hi);
    end
  end

  always_comb begin
    usable = edges_seen_r && (copy_lo_r <= copy_hi_r) && (width >= wide_t'(i_min_width)) &&
        (copy_lo_r > wide_t'(GUARD_LO)) && (copy_hi_r < wide_t'(GUARD_HI)) &&
        (cal_lo_r > wide_t'(GUARD_LO)) && (cal_hi_r < wide_t'(GUARD_HI)) &&
        (start_cal_r.data_code[CODE_W-1] == down_r);
  end

  // --------------------------------------------------------------------------
  // Retrain request
  // --------------------------------------------------------------------------
  // A request in the cycle after another is dropped, because the first one
  // already starts the retrain. A failed move wins the cause over an eye edge
  // in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retrain_r      <= 1'b0;
      retrain_move_r <= 1'b0;
      retrain_held_r <= 1'b0;
    end else begin
      retrain_r      <= retrain_any && !retrain_r;
      retrain_move_r <= fail_retrain_r && !retrain_r;
      retrain_held_r <= (retrain_held_r || retrain_r) && !i_due_clear;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      to_mon_r       <= 1'b0;
      to_data_r      <= 1'b0;
      commit_r       <= 1'b0;
      fail_retrain_r <= 1'b0;
      done_r         <= '0;
      fail_r         <= '0;
    end else begin
      to_mon_r  <= (state_nxt == MV_SWITCH);
      to_data_r <= (state_nxt == MV_RETURN);
      if (state_nxt == MV_RETURN) commit_r <= (state_r == MV_VERIFY);
      fail_retrain_r <= 1'b0;
      done_r         <= '0;
      fail_r         <= '0;
      if (!cut) begin
        if (state_r == MV_RETURN && commit_r) done_r <= sel_r;
        if ((state_r == MV_RETURN && !commit_r) || state_r == MV_FAIL) begin
          fail_r         <= sel_r;
          fail_retrain_r <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_cmd = '0;
    o_cmd.mon_load = state_r == MV_LOAD || (state_r == MV_JUDGE && usable);
    o_cmd.mon_code = load_code;
    o_cmd.flip = (state_r == MV_SWITCH && !cut) || (jumped_r && (cut || state_r == MV_RESTORE));
    o_cmd.restore  = state_r == MV_FAIL || (state_r != MV_IDLE && cut) ||
        (state_r == MV_RETURN && !commit_r);
    o_cmd.commit = state_r == MV_RETURN && commit_r && !cut;
    o_cmd.copy_lo = code_t'(copy_lo_r);
    o_cmd.copy_hi = code_t'(copy_hi_r);
    o_cmd.cal_lo = code_t'(cal_lo_r);
    o_cmd.cal_hi = code_t'(cal_hi_r);
  end

  assign o_retrain_req  = retrain_r;
  assign o_retrain_move = retrain_move_r;
  assign o_sel          = sel_r;
  assign o_done         = done_r;
  assign o_fail         = fail_r;
  assign o_active       = (state_r != MV_IDLE);
  assign o_lane         = lane_r;
  assign o_down         = down_r;
  assign o_to_mon       = to_mon_r;
  assign o_to_data      = to_data_r;
  assign o_commit       = commit_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic pick_beaten;

  always_comb begin
    pick_beaten = 1'b0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (lane_candidate[p].key < best_r.key ||
          (lane_candidate[p].key == best_r.key && lane_idx_t'(p) < best_r.lane)) begin
        pick_beaten = 1'b1;
      end
    end
  end

  logic retrain_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_due_clear) begin
      retrain_seen_r <= 1'b0;
    end else if (o_retrain_req) begin
      retrain_seen_r <= 1'b1;
    end
  end

  // Active cycles of the move. The tracking sequencer starts a move only when
  // the longest one ends before the next update, so no move may run longer.
  localparam int unsigned LONGEST = move_cycles(TRACK_SPAN, SETTLE_WORDS, WALK_WORDS, CHECK_WORDS);
  int unsigned active_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_active) begin
      active_cycles_r <= 0;
    end else begin
      active_cycles_r <= active_cycles_r + 1;
    end
  end

  // verilog_format: off
  a_pick_nearest: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    pick_ready |-> !pick_beaten && lane_candidate[best_r.lane].key == best_r.key)
    else $error("hsd_dll_ctl_move: picked lane is not the nearest due lane");
  a_to_mon_window: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_to_mon |-> o_active && $past(o_active) && $past(o_active, 2))
    else $error("hsd_dll_ctl_move: switch before the monitor window was filled");
  a_one_return: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !(o_to_mon && o_to_data))
    else $error("hsd_dll_ctl_move: switch and return in one cycle");
  a_lane_stable: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_active && $past(o_active) |-> $stable(o_lane) && $stable(o_down))
    else $error("hsd_dll_ctl_move: moving lane changed during a move");
  a_sel_onehot: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $onehot0(sel_r) && (o_active || sel_r == '0))
    else $error("hsd_dll_ctl_move: lane select not one-hot");
  a_one_outcome: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $onehot0({o_done != '0, o_fail != '0}))
    else $error("hsd_dll_ctl_move: move both done and failed");
  a_jump_in_range: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_SWITCH |-> start_cal_r.data_code[CODE_W-1] == down_r)
    else $error("hsd_dll_ctl_move: data code jump leaves the range");
  a_no_start_in_retrain: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_active && !$past(o_active) |-> !o_retrain_req && !retrain_seen_r)
    else $error("hsd_dll_ctl_move: move started while a retrain is requested");
  a_move_length: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_active |-> active_cycles_r < LONGEST)
    else $error("hsd_dll_ctl_move: move longer than the longest move length");
  a_longest_move: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_RETURN && !commit_r |-> active_cycles_r == LONGEST - 1)
    else $error("hsd_dll_ctl_move: move restored after the jump not of the longest length");

  // Move steps and their failures
  cp_move_walk: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_WALK && check_end && !cut);
  cp_move_park: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_PARK && check_end && !step_fail && !cut);
  cp_move_switch: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_SWITCH && !cut);
  cp_move_done_down: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_RETURN && commit_r && down_r && !cut);
  cp_move_done_up: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_RETURN && commit_r && !down_r && !cut);
  cp_move_fail_room: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_CAPTURE && !room_r && !cut);
  cp_move_fail_copy: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_JUDGE && !usable && !cut);
  cp_move_fail_park: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_PARK && check_end && step_fail && !cut);
  cp_move_fail_verify: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_VERIFY && state_nxt == MV_RESTORE && !cut);
  cp_move_cut: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r != MV_IDLE && cut);
  cp_move_retrain_wait: cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    state_r == MV_IDLE && i_due != '0 && i_track_en && !i_sweep_start && i_idle && retrain_held_r);
  // verilog_format: on
`endif

endmodule
