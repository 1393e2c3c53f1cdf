// ============================================================================
// tb_hsd_dll_ctl.sv : eye training testbench with PHY sampler model
// ============================================================================

module tb_hsd_dll_ctl;
  import hsd_pkg::*;
  import hsd_dll_ctl_pkg::limit_t;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned SUB = 16;
  localparam int unsigned UI_SUB = CODES_PER_UI * SUB;
  localparam int unsigned DRIFT_CYCLES = 8192;
  localparam int unsigned TRAIN_BOUND = 24_000;
  localparam int unsigned TRACK_PERIOD = 4096;
  localparam int unsigned CENTRE_LIMIT = 2;
  localparam int unsigned EDGE_GUARD = 2;
  localparam int unsigned DUE_DISTANCE = 5;
  localparam int unsigned EYE_TOLERANCE = 2;
  localparam int unsigned HIST = CODE_LATENCY + 1;
  localparam int unsigned MOVE_CYCLES = 520;
  localparam int unsigned MOVE_BOUND = 2 * TRACK_PERIOD + NUM_PHY_LANES * MOVE_CYCLES;
  localparam int unsigned FAST_DRIFT = 1024;
  localparam int OFFSETS[4] = '{0, 1, 30, 31};

  // Words judged by the park compare, in cycles after o_move_active rises,
  // and by the compare after the jump, in cycles after o_move_to_mon
  localparam int unsigned PARK_FIRST = 359;
  localparam int unsigned PARK_LAST = 422;
  localparam int unsigned VERIFY_FIRST = 13;
  localparam int unsigned VERIFY_LAST = 76;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic       clk = 1'b0;
  logic       rst_n;
  phy_words_t rx_word;
  phy_mask_t  rx_valid;
  phy_words_t mon_word;
  phy_codes_t data_code;
  phy_codes_t mon_code;
  code_t      min_width;
  limit_t     mismatch_limit;
  phy_mask_t  lane_enable;
  logic       sweep_start;
  logic       sweep_done;
  phy_mask_t  lane_pass;
  logic       track_en;
  phy_mask_t  rx_good;
  logic       retrain_req;
  phy_codes_t eye_lo;
  phy_codes_t eye_hi;
  logic       retrain_move;
  phy_mask_t  move_done;
  phy_mask_t  move_fail;
  logic       move_active;
  lane_idx_t  move_lane;
  logic       move_down;
  logic       move_to_mon;
  logic       move_to_data;
  logic       move_commit;
  phy_mask_t  room_down;
  phy_mask_t  room_up;
  logic       pm_idle;
  logic       pm_catch_up;
  logic       move_hold;
  logic       move_urgent;

  always #5 clk = !clk;

  hsd_dll_ctl u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rx_word       (rx_word),
      .i_rx_valid      (rx_valid),
      .i_mon_word      (mon_word),
      .o_data_code     (data_code),
      .o_mon_code      (mon_code),
      .i_min_width     (min_width),
      .i_mismatch_limit(mismatch_limit),
      .i_lane_enable   (lane_enable),
      .i_sweep_start   (sweep_start),
      .o_sweep_done    (sweep_done),
      .o_lane_pass     (lane_pass),
      .i_track_en      (track_en),
      .i_rx_good       (rx_good),
      .o_retrain_req   (retrain_req),
      .o_eye_lo        (eye_lo),
      .o_eye_hi        (eye_hi),
      .o_retrain_move  (retrain_move),
      .o_move_done     (move_done),
      .o_move_fail     (move_fail),
      .o_move_active   (move_active),
      .o_move_lane     (move_lane),
      .o_move_down     (move_down),
      .o_move_to_mon   (move_to_mon),
      .o_move_to_data  (move_to_data),
      .o_move_commit   (move_commit),
      .i_move_room_down(room_down),
      .i_move_room_up  (room_up),
      .i_pm_idle       (pm_idle),
      .i_pm_catch_up   (pm_catch_up),
      .o_move_hold     (move_hold),
      .o_move_urgent   (move_urgent)
  );

  // ==========================================================================
  // PHY model
  // ==========================================================================
  // Positions are in 1/SUB of a code. A sampler at code k is inside copy n
  // of the eye when |k - (centre + n * pitch)| <= width/2 - 1, and then takes bit
  // (32t + i + n) of the lane's stream as bit i of word t: a code one UI
  // higher samples one bit later. Outside every copy it returns random bits.

  class lane_model;
    // Eye centre in SUB units, free to drift past 0 or 64, and width in
    // codes (0 for a lane with no eye)
    int    lane;
    int    centre;
    int    width;

    // Monitor delay-line offset in codes, code latency in cycles, and drift
    // direction in codes per DRIFT_CYCLES
    int    mon_offset;
    int    latency;
    int    drift_dir;
    int    drift_timer;

    int    drift_period;

    // A dead copy models an eye that is only open at the copy trained on
    bit    copy_dead;
    int    live_copy;

    // Copy spacing in SUB units, one UI unless the DLL has a gain error
    int    pitch;

    // Applied codes by age, and the sent words from three cycles back to
    // the next one (stream[3] is the current word)
    code_t data_hist[HIST];
    code_t mon_hist[HIST];
    lfsr_t lfsr;
    word_t stream[5];

    function new(input int p);
      lane         = p;
      lfsr         = lfsr_seed(lane_idx_t'(p));
      drift_timer  = 0;
      drift_period = DRIFT_CYCLES;
      copy_dead    = 1'b0;
      live_copy    = 0;
      pitch        = UI_SUB;
      for (int h = 0; h < HIST; h++) begin
        data_hist[h] = '0;
        mon_hist[h]  = '0;
      end
      for (int s = 0; s < 5; s++) stream[s] = $urandom();
    endfunction

    // Copy of the eye whose centre is nearest code k (in SUB units)
    function automatic int nearest_copy(input int k_sub);
      int d;
      d = k_sub - centre;
      if (d >= 0) return (d + pitch / 2) / pitch;
      return -((-d + pitch / 2 - 1) / pitch);
    endfunction

    function automatic bit in_eye(input int code, output int copy);
      int k_sub;
      int d;
      if (width == 0) return 1'b0;
      k_sub = code * SUB;
      copy  = nearest_copy(k_sub);
      if (copy_dead && copy != live_copy) return 1'b0;
      d = k_sub - (centre + copy * pitch);
      if (d < 0) d = -d;
      return (2 * d <= SUB * width - 2 * SUB);
    endfunction

    function automatic word_t sample_word(input int code);
      int          copy;
      logic [95:0] bits;
      if (!in_eye(code, copy)) return $urandom();
      bits = {stream[4], stream[3], stream[2]};
      return bits[32+copy+:32];
    endfunction

    // Sent bits from position pos of the word before the current one
    function automatic word_t sent_word(input int pos);
      logic [159:0] bits;
      bits = {stream[4], stream[3], stream[2], stream[1], stream[0]};
      return bits[64+pos+:32];
    endfunction

    // One cycle: new transmit word, drift, then both samplers
    function automatic void step(input code_t data_out, input code_t mon_out, input bit prbs,
                                 output word_t data_word, output word_t mon_word_out);
      int mon_eff;
      for (int s = 0; s < 4; s++) stream[s] = stream[s+1];
      if (prbs) begin
        stream[4] = lfsr_word(lfsr);
        lfsr      = lfsr_next(lfsr);
      end else begin
        stream[4] = $urandom();
      end
      if (drift_dir != 0) begin
        drift_timer++;
        if (drift_timer >= drift_period / SUB) begin
          drift_timer = 0;
          centre += drift_dir;
        end
      end
      for (int h = HIST - 1; h > 0; h--) begin
        data_hist[h] = data_hist[h-1];
        mon_hist[h]  = mon_hist[h-1];
      end
      data_hist[0] = data_out;
      mon_hist[0]  = mon_out;
      mon_eff      = int'(mon_hist[latency]) + mon_offset;
      data_word    = sample_word(int'(data_hist[latency]));
      if (mon_eff < 0 || mon_eff > 127) mon_word_out = $urandom();
      else mon_word_out = sample_word(mon_eff);
    endfunction

    function automatic int data_applied();
      return int'(data_hist[latency]);
    endfunction

    // Pass window of one copy, clipped to the code range
    function automatic void window(input int copy, output int lo, output int hi);
      lo = 128;
      hi = -1;
      for (int k = 0; k < NUM_CODES; k++) begin
        int n;
        if (in_eye(k, n) && n == copy) begin
          if (lo == 128) lo = k;
          hi = k;
        end
      end
    endfunction
  endclass

  lane_model lanes                      [NUM_PHY_LANES];
  bit        prbs_mode;
  bit        low_power;
  phy_mask_t silent;
  phy_mask_t gapped;

  // Loop bound of the lane loops run in every cycle. As a variable it keeps
  // the coverage build from unrolling them in every place it copies them to.
  int        lane_count = NUM_PHY_LANES;

  // ==========================================================================
  // Bit errors and RX valid gaps
  // ==========================================================================
  // Every bit of both samplers flips with probability ber, inside the eye as
  // well as outside, from reset on, and with track_ber from the start of
  // traffic when that is set. bit_gap holds the clean bits left before the
  // next flip of each sampler, drawn from the geometric distribution. The
  // reference aligner takes the words before the flips.

  localparam int unsigned VALID_GAP_PERIOD = 20;

  real         ber = 0.0;
  real         track_ber = 0.0;
  int          bit_gap              [NUM_PHY_LANES][2];
  longint      bit_flips;
  phy_words_t  clean_rx;
  phy_words_t  clean_mon;
  int          valid_drop_lane = -1;
  int unsigned valid_drop_cycle;

  function automatic int error_gap();
    real uniform;
    uniform = (real'($urandom()) + 1.0) / 4294967296.0;
    return int'($floor($ln(uniform) / $ln(1.0 - ber)));
  endfunction

  function automatic word_t add_bit_errors(input word_t word, inout int gap);
    while (gap < int'(WORD_W)) begin
      word[gap] = !word[gap];
      bit_flips++;
      gap += 1 + error_gap();
    end
    gap -= int'(WORD_W);
    return word;
  endfunction

  // ==========================================================================
  // Pass rule of a step
  // ==========================================================================
  // Directed errors land on the first checked words of one step of a lane,
  // and the rest of that step is clean. Each error is a flip of bit 0, which
  // the PRBS check reads only in its own word and the tracking compare sees
  // once, so every flip is exactly one mismatched word.

  typedef enum int {
    RULE_NONE,
    RULE_OVER,
    RULE_AT_LIMIT,
    RULE_INVALID
  } rule_case_e;

  // Cycles from a sweep start pulse to the first code, and from the first
  // cycle that shows a step's code to the step's first checked word
  localparam int unsigned SWEEP_START_DELAY = 2;
  localparam int unsigned SWEEP_STEP_CYCLES = 137;
  localparam int unsigned CHECK_OFFSET = 6;

  string       rule_phase = "sweep";
  int unsigned fault_words = 0;
  int unsigned fault_words_sent;
  rule_case_e  rule_case            [NUM_PHY_LANES];
  bit          rule_on_mon          [NUM_PHY_LANES];
  bit          rule_high            [NUM_PHY_LANES];
  int          rule_code            [NUM_PHY_LANES];
  int          rule_words_sent      [NUM_PHY_LANES];
  int          rule_invalid_sent    [NUM_PHY_LANES];
  int          sweep_fail_data      [NUM_PHY_LANES];
  int          sweep_fail_mon       [NUM_PHY_LANES];
  int unsigned sweep_origin;
  bit          rule_armed;

  function automatic bit rule_pass(input int mismatches, input bit invalid);
    return !invalid && mismatches <= int'(mismatch_limit);
  endfunction

  function automatic int rule_words(input rule_case_e c);
    case (c)
      RULE_OVER:     return int'(mismatch_limit) + 1;
      RULE_AT_LIMIT: return int'(mismatch_limit);
      default:       return 0;
    endcase
  endfunction

  // ==========================================================================
  // Training model
  // ==========================================================================
  // A code is open when either sampler set to it passes. Each run of open
  // codes that touches neither code 0 nor 127, and whose data eye is at least
  // min_width codes wide, is a candidate. Runs clear of both ends by more
  // than EDGE_GUARD codes come first, then the data eye centred nearest code
  // 64.

  typedef struct {
    bit pass;
    int copy;
    int lo;
    int hi;
    int mon_lo;
    int mon_hi;
  } choice_t;

  function automatic choice_t model_choice(input int p);
    choice_t best;
    bit      open          [NUM_CODES];
    bit      data          [NUM_CODES];
    int      best_distance;
    bit      best_clear;
    int      run_lo;
    best.pass     = 1'b0;
    best.copy     = 0;
    best_distance = 1000;
    best_clear    = 1'b0;
    if (!lane_enable[p] || silent[p] || gapped[p]) return best;
    for (int k = 0; k < NUM_CODES; k++) begin
      int copy;
      int m;
      m = k + lanes[p].mon_offset;
      data[k] = lanes[p].in_eye(k, copy) && k != sweep_fail_data[p];
      open[k] = data[k] ||
          (m >= 0 && m < NUM_CODES && lanes[p].in_eye(m, copy) && k != sweep_fail_mon[p]);
    end
    run_lo = -1;
    for (int k = 0; k <= NUM_CODES; k++) begin
      if (k < NUM_CODES && open[k]) begin
        if (run_lo < 0) run_lo = k;
      end else if (run_lo >= 0) begin
        int hi;
        int data_lo;
        int data_hi;
        int distance;
        bit clear;
        hi      = k - 1;
        data_lo = -1;
        data_hi = -1;
        for (int c = run_lo; c <= hi; c++) begin
          if (data[c]) begin
            if (data_lo < 0) data_lo = c;
            data_hi = c;
          end
        end
        if (run_lo > 0 && hi < NUM_CODES - 1 && data_lo >= 0 &&
            data_hi - data_lo + 1 >= int'(min_width)) begin
          distance = (data_lo + data_hi >= 128) ? data_lo + data_hi - 128 : 128 - data_lo - data_hi;
          clear = (run_lo > int'(EDGE_GUARD)) && (hi < NUM_CODES - 1 - int'(EDGE_GUARD));
          if (!best.pass || (clear && !best_clear) ||
              (clear == best_clear && distance < best_distance)) begin
            best.pass     = 1'b1;
            best_clear    = clear;
            best_distance = distance;
            best.lo       = data_lo;
            best.hi       = data_hi;
          end
        end
        run_lo = -1;
      end
    end
    if (best.pass) begin
      // Data and monitor eyes of the chosen copy
      int copy;
      void'(lanes[p].in_eye(best.lo, copy));
      best.copy   = copy;
      best.mon_lo = best.lo - lanes[p].mon_offset;
      best.mon_hi = best.hi - lanes[p].mon_offset;
    end
    return best;
  endfunction

  // An eye is marginal when moving it by up to three codes changes the
  // model's choice.
  function automatic bit marginal(input int p);
    choice_t ref_choice;
    int      saved;
    bit      result;
    saved      = lanes[p].centre;
    ref_choice = model_choice(p);
    result     = 1'b0;
    for (int shift = -3 * int'(SUB); shift <= 3 * int'(SUB); shift += int'(SUB) / 2) begin
      choice_t c;
      lanes[p].centre = saved + shift;
      c               = model_choice(p);
      if (c.pass != ref_choice.pass || (c.pass && c.copy != ref_choice.copy)) result = 1'b1;
    end
    lanes[p].centre = saved;
    return result;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;
  choice_t     chosen            [NUM_PHY_LANES];
  bit          open_choice       [NUM_PHY_LANES];
  code_t       last_eye_lo       [NUM_PHY_LANES];
  code_t       last_eye_hi       [NUM_PHY_LANES];
  bit          tracking_check;
  int unsigned retrains_seen;
  int unsigned worst_offset_sub;
  int unsigned track_start_cycle;
  bit          on_monitor        [NUM_PHY_LANES];
  bit          unchecked         [NUM_PHY_LANES];

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Offset of the applied data code from the centre of its copy, SUB units
  function automatic int centre_offset(input int p);
    int k_sub;
    int d;
    k_sub = lanes[p].data_applied() * SUB;
    d     = k_sub - (lanes[p].centre + chosen[p].copy * lanes[p].pitch);
    return (d < 0) ? -d : d;
  endfunction

  // While traffic runs, every passing lane samples inside its chosen copy
  // within CENTRE_LIMIT codes of the centre.
  always @(posedge clk) begin
    cycle++;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      last_eye_lo[p] <= eye_lo[p];
      last_eye_hi[p] <= eye_hi[p];
    end
    if (rst_n && tracking_check) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        // The data sampler's words are unused while the lane is on the
        // monitor window
        if (chosen[p].pass && !on_monitor[p] && !unchecked[p]) begin
          int off;
          int copy;
          off = centre_offset(p);
          checks++;
          if (off > worst_offset_sub) worst_offset_sub = off;
          if (off > int'(CENTRE_LIMIT * SUB)) begin
            fail($sformatf(
                 "lane %0d data code %0d is %0d/%0d codes from centre %0d/%0d",
                 p,
                 lanes[p].data_applied(),
                 off,
                 SUB,
                 lanes[p].centre + chosen[p].copy * lanes[p].pitch,
                 SUB
                 ));
          end
          if (!lanes[p].in_eye(lanes[p].data_applied(), copy) || copy != chosen[p].copy) begin
            fail($sformatf(
                 "lane %0d data sampler at %0d outside its eye", p, lanes[p].data_applied()));
          end

          // Reported eye edges, checked whenever they change
          if (eye_lo[p] != last_eye_lo[p] || eye_hi[p] != last_eye_hi[p]) begin
            int lo;
            int hi;
            lanes[p].window(chosen[p].copy, lo, hi);
            if (lo > 0 && hi < NUM_CODES - 1) begin
              checks++;
              if (int'(eye_lo[p]) - lo > int'(EYE_TOLERANCE) ||
                  lo - int'(eye_lo[p]) > int'(EYE_TOLERANCE) ||
                  int'(eye_hi[p]) - hi > int'(EYE_TOLERANCE) ||
                  hi - int'(eye_hi[p]) > int'(EYE_TOLERANCE)) begin
                fail($sformatf(
                     "lane %0d eye reported %0d..%0d, actual %0d..%0d",
                     p,
                     eye_lo[p],
                     eye_hi[p],
                     lo,
                     hi
                     ));
              end
            end
          end
        end
      end
    end
  end

  // Every tracking move of the data code follows the target rule, with the
  // target taken as the sum of the reported edges. Clipped edges are skipped
  // because the target itself is not clipped. A target half-way between two
  // codes leans toward the last change of the target. The lean after
  // calibration is seen only in a half-way calibrated code, so it is taken
  // as unknown otherwise until the target first changes. The jump of an
  // eye-copy move is not a change.
  code_t step_code [NUM_PHY_LANES];
  bit    step_armed[NUM_PHY_LANES];
  int    lean_sum  [NUM_PHY_LANES];
  bit    lean_up   [NUM_PHY_LANES];
  bit    lean_known[NUM_PHY_LANES];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      int sum;
      sum = int'(eye_lo[p]) + int'(eye_hi[p]);
      if (!rst_n || !sweep_done) begin
        lean_up[p]    <= 2 * int'(data_code[p]) > sum;
        lean_known[p] <= sum % 2 == 1;
        lean_sum[p]   <= sum;
      end else if (sum != lean_sum[p]) begin
        if (sum - lean_sum[p] < int'(CODES_PER_UI) && lean_sum[p] - sum < int'(CODES_PER_UI)) begin
          lean_up[p]    <= sum > lean_sum[p];
          lean_known[p] <= 1'b1;
        end
        lean_sum[p] <= sum;
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (rst_n && track_en && sweep_done && lane_pass[p]) begin
        if (step_armed[p] && data_code[p] != step_code[p] && eye_lo[p] > 0 &&
            eye_hi[p] < NUM_CODES - 1) begin
          int target;
          int code;
          target = int'(eye_lo[p]) + int'(eye_hi[p]);
          code   = int'(step_code[p]);
          checks++;
          if (int'(data_code[p]) == code + 1 && target < 2 * code + 2 &&
              !(target == 2 * code + 1 && (lean_up[p] || !lean_known[p]))) begin
            fail($sformatf("lane %0d data code stepped up from %0d with target %0d", p, code, target
                 ));
          end
          if (int'(data_code[p]) == code - 1 && target > 2 * code - 2 &&
              !(target == 2 * code - 1 && (!lean_up[p] || !lean_known[p]))) begin
            fail($sformatf(
                 "lane %0d data code stepped down from %0d with target %0d", p, code, target));
          end
        end
        step_code[p]  <= data_code[p];
        step_armed[p] <= 1'b1;
      end else begin
        step_armed[p] <= 1'b0;
      end
    end
  end

  // Edge of the chosen data eye nearest either end of the range, in codes
  function automatic int end_margin(input int p);
    int lo;
    int hi;
    lanes[p].window(chosen[p].copy, lo, hi);
    // Both samplers are measured, so take the worse of the two
    begin
      int mlo;
      int mhi;
      mlo = lo - lanes[p].mon_offset;
      mhi = hi - lanes[p].mon_offset;
      if (mlo < lo) lo = mlo;
      if (mhi > hi) hi = mhi;
    end
    return (lo < NUM_CODES - 1 - hi) ? lo : NUM_CODES - 1 - hi;
  endfunction

  // Margin of the low or high edge alone, both samplers
  function automatic int side_margin(input int p, input bit high);
    int lo;
    int hi;
    lanes[p].window(chosen[p].copy, lo, hi);
    if (high)
      return NUM_CODES - 1 - ((hi - lanes[p].mon_offset > hi) ? hi - lanes[p].mon_offset : hi);
    return (lo - lanes[p].mon_offset < lo) ? lo - lanes[p].mon_offset : lo;
  endfunction

  // ==========================================================================
  // Eye-copy moves
  // ==========================================================================
  // A reference aligner frames every lane at a fixed offset and takes the
  // monitor window at the offset one bit over while a move has switched it.
  // A pulse acts on the word formed from the words of its own cycle and the
  // one before, as in the aligner. Every aligned word is compared with the
  // sent stream.

  typedef enum int {
    EXPECT_DONE,
    EXPECT_NO_ROOM,
    EXPECT_FAIL_EARLY,
    EXPECT_FAIL_LATE,
    EXPECT_ANY
  } expect_e;

  string             fault = "none";
  string             cut = "none";
  bit                fault_armed;
  int unsigned       fault_count = 1;
  int unsigned       fault_moves;
  bit                cut_armed;
  bit                cut_flag;
  phy_mask_t         corrupt_data;
  phy_mask_t         corrupt_mon;
  phy_mask_t         room_down_last;
  phy_mask_t         room_up_last;
  int                ref_offset         [NUM_PHY_LANES];
  int                ref_pos            [NUM_PHY_LANES];
  int                win_fill           [NUM_PHY_LANES];
  word_t             data_win           [NUM_PHY_LANES] [3];
  word_t             mon_win            [NUM_PHY_LANES] [3];
  code_t             seen_code          [NUM_PHY_LANES];
  int                need_cycles        [NUM_PHY_LANES];
  bit                align_check;
  int unsigned       align_errors;
  logic        [1:0] active_hist;
  bit                mv_open;
  int                mv_lane;
  bit                mv_down;
  int unsigned       mv_start;
  int unsigned       mv_switch;
  bit                mv_switched;
  bit                mv_returned;
  bit                mv_commit;
  expect_e           mv_expect;
  code_t             mv_code;
  int unsigned       moves_done;
  int unsigned       moves_failed;
  int unsigned       moves_cut;
  int unsigned       move_retrains;
  int unsigned       edge_retrains;
  int unsigned       edge_in_queue;
  bit                retrain_pending;
  int unsigned       queue_waits;
  int unsigned       last_fail_cycle;
  int                move_order         [            $];
  int unsigned       move_starts        [            $];
  int                lane_moves         [NUM_PHY_LANES];
  int                idle_cut_lane = -1;
  int unsigned       idle_cut_cycle;
  bit                idle_cut_redone;

  function automatic word_t window_word(input word_t win[3], input int offset);
    logic [95:0] bits;
    bits = {win[0], win[1], win[2]};
    return bits[32+offset+:32];
  endfunction

  // Outcome that the eyes allow: every margin two codes clear of its limit
  // for a move, two codes past it for a failure, anything in between
  function automatic expect_e copy_outcome(input int p, input bit down);
    int lo;
    int hi;
    int margin;
    lanes[p].window(chosen[p].copy + (down ? -1 : 1), lo, hi);
    if (lo > hi || lo == 0 || hi == NUM_CODES - 1) return EXPECT_FAIL_EARLY;
    margin = hi - lo + 1 - int'(min_width);
    begin
      int list[4];
      list[0] = lo - int'(EDGE_GUARD) - 1;
      list[1] = lo - lanes[p].mon_offset - int'(EDGE_GUARD) - 1;
      list[2] = NUM_CODES - 2 - int'(EDGE_GUARD) - hi;
      list[3] = NUM_CODES - 2 - int'(EDGE_GUARD) - (hi - lanes[p].mon_offset);
      foreach (list[i]) if (list[i] < margin) margin = list[i];
    end
    if (margin >= 2) return EXPECT_DONE;
    if (margin <= -2) return EXPECT_FAIL_EARLY;
    return EXPECT_ANY;
  endfunction

  function automatic void start_tracking_reference();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      ref_offset[p]  = OFFSETS[(p/2)%4];
      ref_pos[p]     = ref_offset[p] + chosen[p].copy;
      win_fill[p]    = 0;
      on_monitor[p]  = 1'b0;
      seen_code[p]   = data_code[p];
      need_cycles[p] = 0;
    end
    cut_flag = 1'b0;
  endfunction

  function automatic void move_begin();
    int p;
    p           = int'(move_lane);
    mv_open     = 1'b1;
    mv_lane     = p;
    mv_down     = move_down;
    mv_start    = cycle;
    mv_switched = 1'b0;
    mv_returned = 1'b0;
    mv_commit   = 1'b0;
    mv_code     = data_code[p];
    move_order.push_back(p);
    move_starts.push_back(cycle);
    need_cycles[p] = 0;
    $display("cycle %0d: move %s of lane %0d from code %0d", cycle, mv_down ? "down" : "up", p,
             mv_code);
    checks++;
    if (!chosen[p].pass) fail($sformatf("move of lane %0d, which did not pass", p));
    // A wide eye moves once, to a copy with more room
    if (wide_mode()) begin
      checks += 2;
      if (lane_moves[p] != 0) fail($sformatf("lane %0d moves again", p));
      if (!move_gains(p, mv_down)) fail($sformatf("lane %0d moves to a copy with no more room", p));
    end
    lane_moves[p]++;
    if (side_margin(p, mv_down) > int'(DUE_DISTANCE) + 2) begin
      fail($sformatf(
           "move %s of lane %0d with its edge %0d codes from the end",
           mv_down ? "down" : "up",
           p,
           side_margin(
               p, mv_down
           )
           ));
    end
    // The move is judged by the room driven in the cycle before o_move_active
    // rose. A room fault is disarmed only after that cycle's room was driven,
    // so the next lane in the queue can still find no room.
    if (!(mv_down ? room_down_last[p] : room_up_last[p])) begin
      mv_expect = EXPECT_NO_ROOM;
    end else if (fault_armed && (fault inside {"no_eye", "park", "park_valid"})) begin
      mv_expect = EXPECT_FAIL_EARLY;
    end else if (fault_armed && fault == "verify") begin
      mv_expect = EXPECT_FAIL_LATE;
    end else if (fault_armed && fault inside {"park_words", "park_valid_early", "verify_words"}) begin
      fault_words_sent = 0;
      if (rule_pass(fault_words, fault == "park_valid_early")) begin
        mv_expect = copy_outcome(p, mv_down);
        if (mv_expect != EXPECT_DONE) begin
          fail($sformatf("lane %0d copy too marginal to judge the compare", p));
        end
      end else begin
        mv_expect = (fault == "verify_words") ? EXPECT_FAIL_LATE : EXPECT_FAIL_EARLY;
      end
    end else begin
      mv_expect = copy_outcome(p, mv_down);
    end
  endfunction

  function automatic void move_end();
    bit        committed;
    phy_mask_t lane_bit;
    lane_bit  = phy_mask_t'(1) << mv_lane;
    committed = mv_returned && mv_commit;
    checks++;
    if (cut_flag || !rst_n) begin
      moves_cut++;
      if (move_done != '0 || move_fail != '0) fail("move cut short still reported an outcome");
      $display("cycle %0d: move of lane %0d cut short", cycle, mv_lane);
    end else begin
      if (move_done != (committed ? lane_bit : '0) ||
          move_fail != (committed ? '0 : lane_bit)) begin
        fail($sformatf(
             "lane %0d move %s, done %h fail %h",
             mv_lane,
             committed ? "committed" : "ended",
             move_done,
             move_fail
             ));
      end
      case (mv_expect)
        EXPECT_DONE:
        if (!committed) fail($sformatf("lane %0d move failed on a usable copy", mv_lane));
        EXPECT_NO_ROOM:
        if (committed || mv_switched || cycle != mv_start + 2) begin
          fail($sformatf(
               "lane %0d move without room ended %0d cycles after it started, not 2",
               mv_lane,
               cycle - mv_start
               ));
        end
        EXPECT_FAIL_EARLY:
        if (committed || mv_switched) begin
          fail($sformatf("lane %0d move switched although it had to fail first", mv_lane));
        end
        EXPECT_FAIL_LATE:
        if (committed || !mv_returned) begin
          fail($sformatf("lane %0d move did not return after the failed compare", mv_lane));
        end
        default: ;
      endcase
      if (committed) begin
        moves_done++;
        if (mv_lane == idle_cut_lane && mv_start > idle_cut_cycle) idle_cut_redone = 1'b1;
        if (data_code[mv_lane] != (mv_code ^ code_t'(CODES_PER_UI))) begin
          fail($sformatf("lane %0d data code %0d after its move", mv_lane, data_code[mv_lane]));
        end
      end else begin
        moves_failed++;
        last_fail_cycle = cycle;
        if (data_code[mv_lane] != mv_code) begin
          fail($sformatf(
               "lane %0d data code %0d after a failed move, was %0d",
               mv_lane,
               data_code[mv_lane],
               mv_code
               ));
        end
      end
      $display("cycle %0d: move of lane %0d %s", cycle, mv_lane, committed ? "done" : "failed");
      if (fault_armed && fault inside {"park_words", "park_valid_early", "verify_words"}) begin
        int unsigned planned;
        planned = (fault == "park_valid_early") ? 1 : fault_words;
        checks++;
        if (fault_words_sent != planned) begin
          fail($sformatf("%0d of %0d faulty words reached the compare", fault_words_sent, planned));
        end
      end
      if (fault_armed) begin
        fault_moves++;
        if (fault_moves >= fault_count) begin
          fault_armed = 1'b0;
          for (int p = 0; p < NUM_PHY_LANES; p++) lanes[p].copy_dead = 1'b0;
        end
      end
    end
    mv_open = 1'b0;
  endfunction

  // Once a cycle, after the words of the cycle are made
  function automatic void move_monitor();
    for (int p = 0; p < lane_count; p++) begin
      for (int w = 2; w > 0; w--) begin
        data_win[p][w] = data_win[p][w-1];
        mon_win[p][w]  = mon_win[p][w-1];
      end
      data_win[p][0] = clean_rx[p];
      mon_win[p][0]  = clean_mon[p];
      if (win_fill[p] < 3) win_fill[p]++;
    end

    if (!rst_n) begin
      if (mv_open) move_end();
      for (int p = 0; p < lane_count; p++) on_monitor[p] = 1'b0;
      active_hist     = '0;
      retrain_pending = 1'b0;
      return;
    end

    // Data code changes: one step while the data window is used, the jump
    // of one UI only while it is not
    if (tracking_check) begin
      for (int p = 0; p < lane_count; p++) begin
        if (data_code[p] != seen_code[p] && chosen[p].pass) begin
          int change;
          change = int'(data_code[p]) - int'(seen_code[p]);
          checks++;
          if (on_monitor[p]) begin
            if (data_code[p] != (seen_code[p] ^ code_t'(CODES_PER_UI))) begin
              fail($sformatf("lane %0d data code changed by %0d on the monitor window", p, change));
            end
          end else if (mv_open && mv_lane == p) begin
            fail($sformatf("lane %0d data code changed by %0d during its move", p, change));
          end else if (change > 1 || change < -1) begin
            fail($sformatf("lane %0d data code jumped by %0d while in use", p, change));
          end
        end
        seen_code[p] = data_code[p];
      end
    end

    // Outcome pulses only at the end of a move
    checks++;
    if ((move_done != '0 || move_fail != '0) && !(active_hist[0] && !move_active)) begin
      fail($sformatf(
           "move outcome pulse done %h fail %h outside the end of a move", move_done, move_fail));
    end
    if (cut_flag && (retrain_req || move_done != '0 || move_fail != '0)) begin
      fail("move cut short made a request");
    end

    // A retrain request bars move starts until tracking stops or a sweep
    // starts, and lanes that are due wait for the retrain
    if (retrain_req) begin
      retrain_pending = 1'b1;
      if (move_hold && !move_active) queue_waits++;
    end
    if (move_active && !active_hist[0]) begin
      checks++;
      if (retrain_pending)
        fail($sformatf("move of lane %0d started after a retrain request", move_lane));
      move_begin();
    end
    if (move_active && mv_open) begin
      checks++;
      if (int'(move_lane) != mv_lane || move_down != mv_down) fail("moving lane changed");
    end

    // Pulses of this cycle act on the words formed in it
    if (move_to_mon) begin
      int p;
      p = int'(move_lane);
      checks++;
      if (!(move_active && active_hist == 2'b11)) fail("switch without two monitor words");
      if (!mv_open || on_monitor[p]) fail("switch outside a move");
      if (!(mv_down ? room_down[p] : room_up[p])) fail("switch without room in the aligner");
      if (mv_expect == EXPECT_FAIL_EARLY) fail($sformatf("lane %0d switched to a bad copy", p));
      on_monitor[p] = 1'b1;
      mv_switched   = 1'b1;
      mv_switch     = cycle;
    end
    if (move_to_data) begin
      int p;
      p = int'(move_lane);
      checks++;
      if (!mv_open || !on_monitor[p]) fail("return without a switch");
      on_monitor[p] = 1'b0;
      mv_returned   = 1'b1;
      mv_commit     = move_commit;
      if (move_commit) begin
        ref_offset[p] += mv_down ? 1 : -1;
        chosen[p].copy += mv_down ? -1 : 1;
        if (ref_offset[p] > 31) begin
          ref_offset[p] -= 32;
          ref_pos[p] -= 32;
        end else if (ref_offset[p] < 0) begin
          ref_offset[p] += 32;
          ref_pos[p] += 32;
        end
      end
    end
    if (!move_active && mv_open && on_monitor[mv_lane] && !move_to_data) begin
      on_monitor[mv_lane] = 1'b0;
    end

    // Aligned words
    if (align_check) begin
      for (int p = 0; p < lane_count; p++) begin
        if (chosen[p].pass && !unchecked[p] && win_fill[p] == 3) begin
          word_t aligned;
          word_t expected;
          if (on_monitor[p]) aligned = window_word(mon_win[p], ref_offset[p] + (mv_down ? 1 : -1));
          else aligned = window_word(data_win[p], ref_offset[p]);
          expected = lanes[p].sent_word(ref_pos[p]);
          checks++;
          if (aligned !== expected) begin
            align_errors++;
            if (align_errors <= 10) begin
              fail($sformatf(
                   "lane %0d aligned word %h, sent %h (offset %0d, %s window)",
                   p,
                   aligned,
                   expected,
                   ref_offset[p],
                   on_monitor[p] ? "monitor" : "data"
                   ));
            end else begin
              errors++;
            end
          end
        end
      end
    end

    if (!move_active && active_hist[0] && mv_open) move_end();
    active_hist = {active_hist[0], move_active};
    if (!track_en || sweep_start) retrain_pending = 1'b0;
  endfunction

  // Injected faults act on the moving lane only, except that a room fault
  // withdraws the room of every lane until a move meets it
  function automatic void set_faults();
    corrupt_data   = '0;
    corrupt_mon    = '0;
    room_down_last = room_down;
    room_up_last   = room_up;
    if (fault_armed && mv_open) begin
      if (fault == "park" && cycle >= mv_start + PARK_FIRST + 10 &&
          cycle <= mv_start + PARK_LAST - 10) begin
        corrupt_mon[mv_lane] = 1'b1;
      end
      if (fault == "park_valid" && cycle == mv_start + (PARK_FIRST + PARK_LAST) / 2) begin
        valid_drop_lane  = mv_lane;
        valid_drop_cycle = cycle;
      end
      if (fault == "verify" && mv_switched && cycle >= mv_switch + VERIFY_FIRST + 10 &&
          cycle <= mv_switch + VERIFY_LAST - 10) begin
        corrupt_data[mv_lane] = 1'b1;
      end

      // Mismatched or invalid words at the start of a compare
      if (fault == "park_words" && cycle >= mv_start + PARK_FIRST &&
          cycle < mv_start + PARK_FIRST + fault_words) begin
        corrupt_mon[mv_lane] = 1'b1;
        fault_words_sent++;
      end
      if (fault == "verify_words" && mv_switched && cycle >= mv_switch + VERIFY_FIRST &&
          cycle < mv_switch + VERIFY_FIRST + fault_words) begin
        corrupt_data[mv_lane] = 1'b1;
        fault_words_sent++;
      end
      if (fault == "park_valid_early" && cycle == mv_start + PARK_FIRST) begin
        valid_drop_lane  = mv_lane;
        valid_drop_cycle = cycle;
        fault_words_sent++;
      end
    end
    room_down = rx_good;
    room_up   = rx_good;
    if (fault_armed && fault == "room_down") room_down = '0;
    if (fault_armed && fault == "room_up") room_up = '0;
  endfunction

  task automatic phy_step();
    set_faults();
    for (int p = 0; p < lane_count; p++) begin
      word_t d;
      word_t m;
      lanes[p].step(data_code[p], mon_code[p], prbs_mode, d, m);
      if (corrupt_data[p]) d[p] = !d[p];
      if (corrupt_mon[p]) m[p+7] = !m[p+7];
      rx_word[p] = d;
      mon_word[p] = m;
      rx_valid[p] = !silent[p] && !(gapped[p] && cycle % VALID_GAP_PERIOD == 0) &&
          !(valid_drop_lane == p && cycle == valid_drop_cycle);
      // Receiver in low power: no valid word
      if (low_power) begin
        rx_word[p]  = $urandom();
        mon_word[p] = $urandom();
        rx_valid[p] = 1'b0;
      end
      clean_rx[p]  = rx_word[p];
      clean_mon[p] = mon_word[p];
      if (ber > 0.0 && !low_power) begin
        rx_word[p]  = add_bit_errors(rx_word[p], bit_gap[p][0]);
        mon_word[p] = add_bit_errors(mon_word[p], bit_gap[p][1]);
      end
    end
    if (rule_armed) rule_inject();
    move_monitor();
    update_monitor();
    hold_monitor();
  endtask

  // ==========================================================================
  // Scenario
  // ==========================================================================

  string       mode = "static";
  string       idle_case = "due";
  int unsigned track_cycles = 20_000;
  int unsigned dead_lanes = 1;
  int unsigned disabled_lanes = 1;
  int unsigned resets = 0;
  int unsigned min_width_arg = 8;
  int unsigned mismatch_limit_arg = 0;
  int unsigned valid_gaps = 0;
  int unsigned idle_cycles = 0;
  int          pitch_error = 0;
  int unsigned min_moves = 0;
  int unsigned min_fails = 0;
  bit          no_retrain = 1'b0;
  bit          expect_order = 1'b0;
  bit          expect_edge = 1'b0;
  bit          expect_queue_wait = 1'b0;
  int          fast_lane = NUM_PHY_LANES - 1;
  int          unused_lane = -1;
  bit          fast_started;
  int          order_lanes                   [$];

  // ==========================================================================
  // Tracking updates and low-power idle
  // ==========================================================================
  // Within an update the monitor code of a passing lane changes once per
  // 25-cycle step, 14 times, and then parks. A change that comes 25 cycles
  // before the next one, and not 25 cycles after the one before, is the
  // first step of an update.

  localparam int unsigned STEP_CYCLES = 25;
  localparam int unsigned UPDATE_GAP = 380;
  localparam int unsigned CODE_HIST = 512;

  bit          watch_updates;
  bit          idle_quiet;
  int          ref_lane;
  code_t       mon_seen       [NUM_PHY_LANES];
  int unsigned mon_change     [NUM_PHY_LANES];
  int unsigned mon_gap        [NUM_PHY_LANES];
  code_t       mon_hist       [NUM_PHY_LANES] [CODE_HIST];
  code_t       data_seen      [NUM_PHY_LANES];
  code_t       idle_data_code [NUM_PHY_LANES];
  int unsigned update_starts  [NUM_PHY_LANES] [        $];
  int unsigned catch_up_counts[            4];

  function automatic bit idle_cut_mode();
    return cut inside {"idle_walk", "idle_switch", "idle_return"};
  endfunction

  function automatic void watch_start();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      mon_seen[p]   = mon_code[p];
      mon_change[p] = cycle;
      mon_gap[p]    = 0;
      data_seen[p]  = data_code[p];
      update_starts[p].delete();
    end
    watch_updates = 1'b1;
  endfunction

  // Once a cycle, after the words of the cycle are made
  function automatic void update_monitor();
    // Eyes of the idle mode stay clear of the guards
    if (watch_updates && mode == "idle" && (retrain_req || move_active)) begin
      fail("retrain request or move in the idle mode");
    end
    for (int p = 0; p < lane_count; p++) begin
      if (watch_updates && chosen[p].pass) begin
        if (mon_code[p] != mon_seen[p]) begin
          int unsigned gap;
          gap = cycle - mon_change[p];
          if (gap == STEP_CYCLES && mon_gap[p] != STEP_CYCLES) begin
            update_starts[p].push_back(mon_change[p]);
          end
          mon_gap[p]    = gap;
          mon_change[p] = cycle;
          checks++;
          if (idle_quiet) fail($sformatf("lane %0d monitor code changed while idle", p));
        end
        // Outside moves, tracking moves the data code one step at a time
        if (!mv_open && data_code[p] != data_seen[p]) begin
          int change;
          change = int'(data_code[p]) - int'(data_seen[p]);
          checks++;
          if (change > 1 || change < -1) begin
            fail($sformatf("lane %0d data code changed by %0d outside a move", p, change));
          end
        end
        if (idle_quiet && data_code[p] != idle_data_code[p]) begin
          fail($sformatf("lane %0d data code changed while idle", p));
        end
      end
      mon_seen[p]                  = mon_code[p];
      data_seen[p]                 = data_code[p];
      mon_hist[p][cycle%CODE_HIST] = mon_code[p];
    end
  endfunction

  function automatic int unsigned last_start();
    if (update_starts[ref_lane].size() == 0) return 0;
    return update_starts[ref_lane][update_starts[ref_lane].size()-1];
  endfunction

  // Waits for an update that starts after the given cycle
  task automatic next_update(input int unsigned after, output int unsigned start);
    int unsigned waited;
    waited = 0;
    while (!(update_starts[ref_lane].size() > 0 && last_start() > after) &&
           waited < 2 * TRACK_PERIOD) begin
      run_cycles(1);
      waited++;
    end
    if (waited >= 2 * TRACK_PERIOD) fail("no tracking update seen");
    start = last_start();
  endtask

  // Checks of the reference aligner and of the data code start afresh after
  // the words of the idle period
  function automatic void resume_checks();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      win_fill[p]    = 0;
      seen_code[p]   = data_code[p];
      need_cycles[p] = 0;
    end
    cut_flag       = 1'b0;
    tracking_check = 1'b1;
    align_check    = 1'b1;
  endfunction

  // Checks in the first cycles of an idle period: a stopped update leaves
  // the monitor parked where it was and the data code alone, and a cut move
  // is over in the next cycle with its data code on the old copy, or on the
  // new one after a committed return
  bit    stop_check;
  bit    cut_check;
  bit    cut_complete;
  int    cut_lane;
  code_t cut_code;
  code_t park_code [NUM_PHY_LANES];
  code_t held_code [NUM_PHY_LANES];

  function automatic void idle_entry_checks(input int unsigned age);
    if (cut_check && age == 1) begin
      code_t expected;
      expected = cut_complete ? cut_code ^ code_t'(CODES_PER_UI) : cut_code;
      checks += 2;
      if (move_active) fail("move still active in the cycle after idle");
      if (data_code[cut_lane] != expected) begin
        fail($sformatf(
             "lane %0d data code %0d after idle in its move, %0d expected",
             cut_lane,
             data_code[cut_lane],
             expected
             ));
      end
    end
    if (stop_check && age == 3) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (chosen[p].pass) begin
          checks += 2;
          if (mon_code[p] != park_code[p]) begin
            fail($sformatf(
                 "lane %0d monitor at %0d after idle stopped the update, parked at %0d",
                 p,
                 mon_code[p],
                 park_code[p]
                 ));
          end
          if (data_code[p] != held_code[p]) begin
            fail($sformatf("lane %0d data code changed by the stopped update", p));
          end
        end
      end
    end
  endfunction

  // Idle from the current cycle up to the catch-up pulse, with the PHY in low
  // power in between. Called at a falling edge, before or after the PHY step
  // of that cycle.
  task automatic idle_until(input int unsigned pulse_at, input bit stepped);
    int unsigned from;
    from           = cycle;
    pm_idle        = 1'b1;
    tracking_check = 1'b0;
    align_check    = 1'b0;
    if (!stepped) phy_step();
    while (cycle + 1 < pulse_at) begin
      @(negedge clk);
      idle_entry_checks(cycle - from);
      low_power = (cycle >= from + 10) && (cycle + 40 < pulse_at);
      if (cycle == from + 3) begin
        for (int p = 0; p < NUM_PHY_LANES; p++) idle_data_code[p] = data_code[p];
        idle_quiet = 1'b1;
      end
      phy_step();
    end
    stop_check = 1'b0;
    cut_check  = 1'b0;
    @(negedge clk);
    low_power   = 1'b0;
    idle_quiet  = 1'b0;
    pm_idle     = 1'b0;
    pm_catch_up = 1'b1;
    phy_step();
    @(negedge clk);
    pm_catch_up = 1'b0;
    phy_step();
  endtask

  // The catch-up updates start back to back from the pulse, and the next
  // update follows one period after the last of them
  task automatic check_catch_up(input int unsigned pulse, input int unsigned expected);
    int unsigned chain;
    int unsigned last;
    int unsigned after [$];
    while (cycle < pulse + expected * UPDATE_GAP + TRACK_PERIOD + 2 * STEP_CYCLES + 10) begin
      run_cycles(1);
      if (!tracking_check && cycle == pulse + expected * UPDATE_GAP) resume_checks();
    end
    for (int i = 0; i < update_starts[ref_lane].size(); i++) begin
      if (update_starts[ref_lane][i] >= pulse) after.push_back(update_starts[ref_lane][i]);
    end
    chain = 0;
    last  = pulse;
    foreach (after[i]) begin
      if (after[i] - last <= ((chain == 0) ? 3 : UPDATE_GAP)) begin
        chain++;
        last = after[i];
      end
    end
    checks += 2;
    $display("cycle %0d: %0d catch-up updates after the pulse in cycle %0d, %0d expected", cycle,
             chain, pulse, expected);
    if (chain != expected) begin
      fail($sformatf("%0d catch-up updates, %0d expected (starts %p)", chain, expected, after));
    end
    if (after.size() <= chain || after[chain] < last + TRACK_PERIOD - 2 ||
        after[chain] > last + TRACK_PERIOD + 2) begin
      fail($sformatf("update after the catch-up not one period after %0d (starts %p)", last, after
           ));
    end
  endtask

  // Idle periods after which 0, 1, 2 and 3 update periods have passed since
  // the last completed update, twice each in random order. With
  // +idle_case=stop the idle starts inside an update, and the pulse comes
  // less than one period after a whole number of periods, so that counting
  // from the stopped update would give one catch-up update too few. With
  // +idle_case=edge the pulses come on both sides of the first three steps
  // of the catch-up table, six after a completed update and two with the
  // idle inside an update.
  localparam int unsigned EDGE_CASES = 8;
  localparam int unsigned EDGE_STOPS = 2;
  localparam int unsigned EDGE_OFFSETS[EDGE_CASES] = '{
      8190,
      8191,
      12286,
      12287,
      16382,
      16383,
      8190,
      8191
  };

  // Catch-up updates for a pulse in cycle c of the last completed update,
  // by the table of catch-up updates, whose cycles count from cycle -1
  function automatic int unsigned catch_up_expected(input int unsigned c);
    int unsigned since;
    int unsigned count;
    since = c + 1;
    if (since < 2 * TRACK_PERIOD) return 1;
    count = 2 + (since - 2 * TRACK_PERIOD) / TRACK_PERIOD;
    return (count > 31) ? 31 : count;
  endfunction

  task automatic run_idle_cases();
    int unsigned cases[$];
    start_tracking();
    ref_lane = -1;
    for (int p = NUM_PHY_LANES - 1; p >= 0; p--) if (chosen[p].pass) ref_lane = p;
    if (ref_lane < 0) begin
      fail("no lane passed");
      return;
    end
    watch_start();
    for (int k = 0; k < 8; k++) cases.push_back(k % 4);
    if (idle_case == "edge") foreach (cases[k]) cases[k] = k;
    cases.shuffle();
    if (idle_case == "stop") foreach (cases[i]) cases[i] = 1 + (cases[i] % 3);
    foreach (cases[i]) begin
      int unsigned start;
      int unsigned base;
      int unsigned idle_at;
      int unsigned pulse;
      int unsigned due;
      bit          stop;
      next_update(last_start(), start);
      due  = cases[i];
      stop = (idle_case == "stop") || (idle_case == "edge" && due >= EDGE_CASES - EDGE_STOPS);
      if (idle_case == "edge") begin
        // A stop needs a completed update before the stopped one
        if (stop && update_starts[ref_lane].size() < 2) next_update(start, start);
        idle_at = start + (stop ? $urandom_range(300, 40) : $urandom_range(500, 360));
        base = stop ? update_starts[ref_lane][update_starts[ref_lane].size()-2] : start;
        pulse = base + EDGE_OFFSETS[due];
      end else if (idle_case == "stop") begin
        // Idle inside the update, whose results are dropped, so the
        // periods count from the update before it
        idle_at = start + $urandom_range(300, 40);
        base = (update_starts[ref_lane].size() > 1) ?
            update_starts[ref_lane][update_starts[ref_lane].size()-2] : start - TRACK_PERIOD;
        pulse = base + due * TRACK_PERIOD + $urandom_range(3900, (due == 1) ? 800 : 100);
      end else begin
        idle_at = start + $urandom_range(500, 360);
        base    = start;
        pulse   = base + due * TRACK_PERIOD + $urandom_range(3900, (due == 0) ? 1200 : 100);
      end
      while (cycle + 1 < idle_at) run_cycles(1);
      @(negedge clk);
      if (stop) begin
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          park_code[p] = mon_hist[p][(start-1)%CODE_HIST];
          held_code[p] = data_code[p];
        end
        stop_check = 1'b1;
      end
      idle_until(pulse, 1'b0);
      if (idle_case == "edge") begin
        $display("cycle %0d: pulse in cycle %0d of the update of cycle %0d", cycle, pulse - base,
                 base);
        check_catch_up(pulse, catch_up_expected(pulse - base));
      end else begin
        check_catch_up(pulse, (due == 0) ? 1 : due);
        catch_up_counts[due]++;
      end
    end

    // Every passing lane runs every update
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (chosen[p].pass) begin
        checks++;
        if (update_starts[p] != update_starts[ref_lane]) begin
          fail($sformatf("lane %0d updates differ from lane %0d", p, ref_lane));
        end
      end
    end
    tracking_check = 1'b0;
    align_check    = 1'b0;
  endtask

  // ==========================================================================
  // Due flags, move order and own HOLD
  // ==========================================================================
  // With static eyes the measured edges are the model's windows, so the due
  // flags are predicted exactly. A lane's flag, direction and distance are
  // decided at the end of every update it takes part in, one cycle after the
  // monitor parks, and cleared at its move start, while tracking is off and
  // by a sweep start. HOLD follows the flags and o_move_active one cycle
  // later, and so does its urgency, which needs two due lanes or one due
  // lane within URGENT_CODES of its range end. A move starts three cycles
  // after it is free to, and takes the due lane nearest its range end, the
  // lowest-numbered on a tie.
  //
  // An update occupies its cycles -2 to UPDATE_LAST, counted from its first
  // walk step. A move starts only when even the longest one, whose compare
  // after the jump fails (last active cycle 518), ends before the next
  // update occupies a cycle, so the last start is in cycle MOVE_LAST_START
  // of an update and a queue of moves runs seven per period.

  localparam int unsigned DUE_CYCLE = 352;
  localparam int unsigned UPDATE_BEFORE = 2;
  localparam int unsigned UPDATE_LAST = 354;
  localparam int unsigned START_DELAY = 3;
  localparam int unsigned MOVE_FIRST_START = UPDATE_LAST + 1 + START_DELAY;
  localparam int unsigned MOVE_LONGEST = 519;
  localparam int unsigned MOVE_LAST_START = TRACK_PERIOD - UPDATE_BEFORE - MOVE_LONGEST;
  localparam int unsigned LANE_HIST = 1024;
  localparam int URGENT_CODES = 3;
  localparam int unsigned URGENT_IDLE = 3000;

  string             due_set = "edge";
  bit                model_on;
  bit                latency_check;
  bit                model_due          [NUM_PHY_LANES];
  bit                model_down         [NUM_PHY_LANES];
  int                model_distance     [NUM_PHY_LANES];
  bit                hold_expect;
  bit                urgent_expect;
  int unsigned       urgent_cycles;
  int unsigned       hold_only_cycles;
  bit                active_seen;
  bit                hold_seen;
  bit                due_any_last;
  int                active_lane_hist   [    LANE_HIST];
  logic        [1:0] track_sampled = '0;
  logic        [1:0] sweep_sampled = '0;
  logic        [1:0] rst_sampled = '0;
  int unsigned       due_since;
  int unsigned       last_move_end;
  int unsigned       hold_idle_cycles;
  int unsigned       hold_run;
  int unsigned       hold_falls_move;
  int unsigned       hold_falls_track;
  int unsigned       hold_falls_sweep;
  int unsigned       order_checks;
  int unsigned       latency_checks;
  int unsigned       update_checks;

  // Lane plan of the due modes: distance of the near edge (0 for an eye in
  // the middle of the range) and its side
  int                plan_distance      [NUM_PHY_LANES];
  bit                plan_high          [NUM_PHY_LANES];
  int                plan_span          [NUM_PHY_LANES];

  always @(posedge clk) begin
    track_sampled <= {track_sampled[0], track_en};
    sweep_sampled <= {sweep_sampled[0], sweep_start};
    rst_sampled   <= {rst_sampled[0], rst_n};
  end

  // Near edges of the chosen copy, the worse of the two samplers
  function automatic void near_edges(input int p, output int low_edge, output int high_edge);
    int lo;
    int hi;
    lanes[p].window(chosen[p].copy, lo, hi);
    low_edge  = (lo - lanes[p].mon_offset < lo) ? lo - lanes[p].mon_offset : lo;
    high_edge = (hi - lanes[p].mon_offset > hi) ? hi - lanes[p].mon_offset : hi;
  endfunction

  // A move gains room when the copy's near edge, one UI away, ends up farther
  // from its range end than the near edge is now and clear of the guard
  function automatic bit move_gains(input int p, input bit down);
    int low_edge;
    int high_edge;
    int now;
    int after;
    near_edges(p, low_edge, high_edge);
    if (down) begin
      now   = NUM_CODES - 1 - high_edge;
      after = low_edge - int'(CODES_PER_UI);
    end else begin
      now   = low_edge;
      after = NUM_CODES - 1 - (high_edge + int'(CODES_PER_UI));
    end
    return (after > now) && (after > int'(EDGE_GUARD));
  endfunction

  // Outcome of an update for a lane whose eye stays where it is
  function automatic void due_rule(input int p, output bit due, output bit down,
                                   output int distance, output bit retrain);
    int lo;
    int hi;
    int low_edge;
    int high_edge;
    lanes[p].window(chosen[p].copy, lo, hi);
    near_edges(p, low_edge, high_edge);
    retrain = (lo > hi) || (low_edge <= 0) || (high_edge >= NUM_CODES - 1) ||
        (low_edge <= int'(DUE_DISTANCE) && high_edge >= NUM_CODES - 1 - int'(DUE_DISTANCE));
    down = high_edge >= NUM_CODES - 1 - int'(DUE_DISTANCE);
    due = !retrain && (down || low_edge <= int'(DUE_DISTANCE)) && move_gains(p, down);
    distance = down ? NUM_CODES - 1 - high_edge : low_edge;
  endfunction

  function automatic int model_pick();
    int best;
    best = -1;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (model_due[p] && (best < 0 || model_distance[p] < model_distance[best])) best = p;
    end
    return best;
  endfunction

  function automatic bit model_any_due();
    foreach (model_due[p]) if (model_due[p]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit model_urgent();
    int due_count;
    bit near;
    due_count = 0;
    near      = 1'b0;
    foreach (model_due[p]) begin
      if (model_due[p]) begin
        due_count++;
        if (model_distance[p] <= URGENT_CODES) near = 1'b1;
      end
    end
    return (due_count >= 2) || near;
  endfunction

  // Once a cycle, after the words of the cycle are made
  function automatic void hold_monitor();
    bit settled;
    active_lane_hist[cycle%LANE_HIST] = move_active ? int'(move_lane) : -1;
    settled = (rst_sampled == 2'b11) && rst_n;

    // Rules that hold in every test
    if (settled) begin
      checks++;
      if (active_seen && move_hold !== 1'b1) fail("own HOLD low in the cycle after a move");
      if ((!track_sampled[1] || sweep_sampled[1]) && move_hold !== 1'b0) begin
        fail("own HOLD high two cycles after tracking stopped or a sweep started");
      end
      if (move_active && !active_seen && move_hold !== 1'b1) fail("move started without own HOLD");
    end

    // Every update runs clear of moves, and every lane in use takes part:
    // its monitor leaves the park for the first walk step in cycle 0
    if (settled && watch_updates && ref_lane >= 0 && update_starts[ref_lane].size() > 0 &&
        cycle == last_start() + UPDATE_LAST) begin
      int unsigned start;
      start = last_start();
      update_checks++;
      for (int unsigned c = start - UPDATE_BEFORE; c <= cycle; c++) begin
        if (active_lane_hist[c%LANE_HIST] >= 0) begin
          fail($sformatf(
               "move of lane %0d active in cycle %0d of the update starting in cycle %0d",
               active_lane_hist[c%LANE_HIST],
               int'(c - start),
               start
               ));
          break;
        end
      end
      for (int p = 0; p < lane_count; p++) begin
        if (chosen[p].pass && rx_good[p] &&
            mon_hist[p][start%CODE_HIST] == mon_hist[p][(start-1)%CODE_HIST]) begin
          fail($sformatf("lane %0d sat out the update starting in cycle %0d", p, start));
        end
      end
    end

    if (model_on && settled) begin
      checks++;
      if (move_hold !== hold_expect) begin
        fail($sformatf("own HOLD %b, expected %b", move_hold, hold_expect));
      end
      checks++;
      if (move_urgent !== urgent_expect) begin
        fail($sformatf("urgent HOLD %b, expected %b", move_urgent, urgent_expect));
      end

      // Update ends, then clears, then the move start
      if (update_starts[ref_lane].size() > 0 && cycle == last_start() + DUE_CYCLE) begin
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          if (chosen[p].pass && rx_good[p]) begin
            bit retrain;
            due_rule(p, model_due[p], model_down[p], model_distance[p], retrain);
            if (retrain) fail($sformatf("lane %0d placed for a retrain", p));
          end
        end
      end
      if (!track_sampled[0] || sweep_sampled[0]) begin
        foreach (model_due[p]) model_due[p] = 1'b0;
      end
      if (move_active && !active_seen) begin
        int expected_lane;
        expected_lane = model_pick();
        order_checks++;
        if (expected_lane < 0) begin
          fail($sformatf("move of lane %0d with no lane due", move_lane));
        end else if (int'(move_lane) != expected_lane ||
                     move_down != model_down[expected_lane]) begin
          fail($sformatf(
               "move %s of lane %0d, expected %s of lane %0d (distance %0d)",
               move_down ? "down" : "up",
               move_lane,
               model_down[expected_lane] ? "down" : "up",
               expected_lane,
               model_distance[expected_lane]
               ));
        end
        if (latency_check) begin
          int unsigned from;
          int unsigned expected;
          from     = (due_since > last_move_end) ? due_since : last_move_end;
          expected = from + START_DELAY;
          if (update_starts[ref_lane].size() > 0) begin
            // Held back by the last update, or by the one before it when a
            // move would not have ended before the last one
            if (expected + TRACK_PERIOD > last_start() + MOVE_LAST_START &&
                expected < last_start() + MOVE_FIRST_START) begin
              expected = last_start() + MOVE_FIRST_START;
            end
            // Too late for this period: the next update's slot
            if (expected > last_start() + MOVE_LAST_START) begin
              expected = last_start() + TRACK_PERIOD + MOVE_FIRST_START;
            end
          end
          latency_checks++;
          if (cycle != expected) begin
            fail($sformatf("move started in cycle %0d, expected %0d", cycle, expected));
          end
        end
        if (expected_lane >= 0) model_due[move_lane] = 1'b0;
      end
      if (model_any_due() && !due_any_last) due_since = cycle;
      due_any_last  = model_any_due();
      hold_expect   = due_any_last || move_active;
      urgent_expect = model_urgent();
    end
    if (settled && move_urgent) urgent_cycles++;
    if (settled && move_hold && !move_urgent) hold_only_cycles++;

    // Events that the scenarios must reach
    if (!move_active && active_seen) last_move_end = cycle;
    if (settled && hold_seen && !move_hold) begin
      if (!track_sampled[1]) hold_falls_track++;
      else if (sweep_sampled[1]) hold_falls_sweep++;
      else if (last_move_end == cycle - 1) hold_falls_move++;
    end
    if (pm_idle && move_hold) hold_idle_cycles++;
    hold_run = move_hold ? hold_run + 1 : 0;
    if (wide_mode() && hold_run == MOVE_BOUND) fail("own HOLD high for a whole move bound");
    active_seen = move_active;
    hold_seen   = move_hold;
  endfunction

  // Eye whose near edge, the worse of the two samplers, lies the given
  // distance from the low or high range end. Training sees only this copy.
  function automatic void place_near_end(input int p, input int distance, input bit high);
    lane_model l;
    int        half;
    int        frac;
    int        target;
    int        lo;
    int        hi;
    l            = lanes[p];
    l.mon_offset = $urandom_range(8) - 4;
    half         = $urandom_range(19, 11);
    frac         = $urandom_range(SUB - 1);
    l.width      = 2 * half + 2;
    if (high) begin
      target   = NUM_CODES - 1 - distance + ((l.mon_offset < 0) ? l.mon_offset : 0);
      l.centre = (target - half) * SUB + frac;
    end else begin
      target   = distance + ((l.mon_offset > 0) ? l.mon_offset : 0);
      l.centre = (target + half) * SUB - frac;
    end
    l.copy_dead = 1'b1;
    l.live_copy = 0;
    l.window(0, lo, hi);
    if ((high ? hi : lo) != target)
      $fatal(1, "lane %0d placed at %0d..%0d, not at %0d", p, lo, hi, target);
  endfunction

  // Wide eye whose near edges, the worse of the two samplers, lie the given
  // distance from one end and span codes apart (high minus low). Training sees only this copy.
  function automatic void place_wide(input int p, input int distance, input bit high,
                                     input int span);
    lane_model l;
    int        data_span;
    int        half;
    int        lo;
    int        hi;
    int        near_lo;
    int        near_hi;
    l = lanes[p];
    // The data eye is kept to 60 codes, which training covers in its bound
    l.mon_offset = $urandom_range(8) - 4;
    if (span > 59 && l.mon_offset == 0) l.mon_offset = $urandom_range(1) ? 1 : -1;
    // A drifting centre spends most of its time between two codes, where an
    // even data span is one code narrower, so a drifting eye gets an odd one
    if (mode == "wide_drift" && (span - ((l.mon_offset < 0) ? -l.mon_offset : l.mon_offset)) % 2 == 0)
      l.mon_offset += (l.mon_offset > 0) ? -1 : 1;
    data_span = span - ((l.mon_offset < 0) ? -l.mon_offset : l.mon_offset);
    if (high) hi = NUM_CODES - 1 - distance + ((l.mon_offset < 0) ? l.mon_offset : 0);
    else hi = distance + ((l.mon_offset > 0) ? l.mon_offset : 0) + data_span;
    lo = hi - data_span;
    // An even span needs a centre on a code, an odd one a centre between two
    half = (data_span + 1) / 2;
    l.width = 2 * half + 2;
    if (data_span % 2 == 0) l.centre = (lo + half) * SUB;
    else l.centre = (lo + half - 1) * SUB + $urandom_range(SUB - 1, 1);
    l.copy_dead = 1'b1;
    l.live_copy = 0;
    l.window(0, near_lo, near_hi);
    if (near_lo != lo || near_hi != hi) begin
      $fatal(1, "lane %0d placed at %0d..%0d, not at %0d..%0d", p, near_lo, near_hi, lo, hi);
    end
  endfunction

  function automatic void place_middle(input int p);
    int half;
    half                = $urandom_range(19, 11);
    lanes[p].mon_offset = $urandom_range(8) - 4;
    lanes[p].width      = 2 * half + 2;
    lanes[p].centre     = $urandom_range(72, 56) * SUB + $urandom_range(SUB - 1);
  endfunction

  function automatic void plan_lanes();
    int order[NUM_PHY_LANES];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      int p;
      p                = order[i];
      plan_distance[p] = 0;
      plan_span[p]     = 0;
      plan_high[p]     = $urandom_range(1);
      case ((mode == "due") ? due_set : mode)
        // Due at exactly the due distance and not one code further out
        "edge": begin
          if (i < 12) begin
            plan_distance[p] = int'(DUE_DISTANCE) + ((i % 4) >= 2);
            plan_high[p]     = (i % 2);
          end
        end
        // Due lanes at every distance, with ties, and two lanes just outside
        "order": begin
          if (i < 12) plan_distance[p] = $urandom_range(DUE_DISTANCE, 1);
          else if (i < 14) plan_distance[p] = $urandom_range(DUE_DISTANCE + 3, DUE_DISTANCE + 1);
        end
        "hold": begin
          if (i < 5) plan_distance[p] = $urandom_range(DUE_DISTANCE, 1);
        end
        // A queue of moves longer than one update period
        "queue": begin
          if (i < NUM_PHY_LANES - 1) plan_distance[p] = $urandom_range(DUE_DISTANCE, 1);
        end
        // Due lanes in use, and one due lane out of use that drifts off its end
        "unused": begin
          if (i < 5) plan_distance[p] = $urandom_range(DUE_DISTANCE, 1);
          if (i == 0) begin
            plan_distance[p] = DUE_DISTANCE;
            unused_lane      = p;
          end
        end
        // Every lane in the middle, the rounds of run_urgent place their own
        "urgent":    ;
        "edge_wait": plan_distance[p] = 1;
        // Wide eyes on both sides of the sum bound and of the guard, each
        // pair at both ends, then at random
        "wide_ends": begin
          int set_distance[13] = '{3, 3, 3, 3, 4, 4, 4, 4, 1, 1, 1, 1, 5};
          int set_span[13] = '{56, 57, 56, 57, 54, 55, 54, 55, 59, 60, 59, 60, 0};
          if (i < 13) begin
            plan_distance[p] = set_distance[i];
            plan_span[p]     = (set_span[i] == 0) ? $urandom_range(59, 53) : set_span[i];
            if (i < 12) plan_high[p] = (i / 2) % 2;
          end else if (i < 17) begin
            plan_distance[p] = $urandom_range(DUE_DISTANCE, 1);
            plan_span[p]     = $urandom_range(59, 53);
          end
        end
        // Wide eyes drifting to their near end. Those that can gain room
        // move within four codes of drift, and two whose move never gains
        // room reach the end after five.
        "wide_drift": begin
          if (i < 2) begin
            plan_distance[p] = DUE_DISTANCE;
            plan_span[p]     = 60;
            plan_high[p]     = i;
          end else if (i < 17) begin
            plan_distance[p] = $urandom_range(DUE_DISTANCE - 1, 3);
            plan_span[p]     = $urandom_range(59, 53);
          end
        end
        // Every lane at the due distance
        default:     plan_distance[p] = DUE_DISTANCE;
      endcase
    end
    ref_lane = -1;
    for (int p = NUM_PHY_LANES - 1; p >= 0; p--) begin
      if (plan_distance[p] == 0) begin
        place_middle(p);
        ref_lane = p;
      end else if (plan_span[p] != 0) begin
        place_wide(p, plan_distance[p], plan_high[p], plan_span[p]);
      end else begin
        place_near_end(p, plan_distance[p], plan_high[p]);
      end
    end
    $display("lane  plan  span  centre  width  mon_off");
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      $display("%4d  %2d %s  %4d  %6.2f  %5d  %7d", p, plan_distance[p],
               plan_distance[p] == 0 ? "-" : (plan_high[p] ? "H" : "L"), plan_span[p],
               real'(lanes[p].centre) / SUB, lanes[p].width, lanes[p].mon_offset);
    end
  endfunction

  // Training saw only the planned copy. Both copies exist from then on.
  function automatic void release_copies();
    if (!(mode inside {"due", "batch", "edge_wait", "wide_drift"})) return;
    for (int p = 0; p < NUM_PHY_LANES; p++) lanes[p].copy_dead = 1'b0;
  endfunction

  // Training again on the planned copies
  task automatic train_planned(input bit keep_track);
    watch_updates = 1'b0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (plan_distance[p] != 0) begin
        lanes[p].copy_dead = 1'b1;
        lanes[p].live_copy = 0;
      end
    end
    train(1'b1, keep_track);
    release_copies();
  endtask

  task automatic wait_move_start(input int unsigned bound);
    int unsigned waited;
    waited = 0;
    while (!(move_active && mv_open) && waited < bound) begin
      run_cycles(1);
      waited++;
    end
    if (!move_active) fail("no move started");
  endtask

  // Every lane that the model finds due moves once, in the order of the
  // model, and no other lane moves
  task automatic run_due();
    int unsigned limit;
    int          moves   [NUM_PHY_LANES];
    bit          expected[NUM_PHY_LANES];
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      bit down;
      int distance;
      bit retrain;
      expected[p] = 1'b0;
      if (chosen[p].pass) due_rule(p, expected[p], down, distance, retrain);
    end
    start_tracking();
    watch_start();
    model_on      = 1'b1;
    latency_check = 1'b1;
    limit         = cycle + 3 * TRACK_PERIOD + NUM_PHY_LANES * MOVE_CYCLES;
    while (cycle < limit) begin
      run_cycles(1);
      if (retrain_req) fail("retrain requested");
    end
    foreach (moves[p]) moves[p] = 0;
    foreach (move_order[i]) moves[move_order[i]]++;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      checks++;
      if (moves[p] != int'(expected[p])) begin
        fail($sformatf(
             "lane %0d with its edge %0d codes from the end moved %0d times, %0d expected",
             p,
             plan_distance[p],
             moves[p],
             expected[p]
             ));
      end
    end
    checks += 2;
    if (order_checks == 0) fail("no move order checked");
    if (move_hold !== 1'b0 || model_any_due()) fail("own HOLD or a due lane left after the moves");
    if (due_set == "queue") check_queue();
    $display("%0d moves in model order, %0d start times checked, %0d updates checked",
             order_checks, latency_checks, update_checks);
    tracking_check = 1'b0;
    align_check    = 1'b0;
  endtask

  // A queue that an update finds due starts QUEUE_PER_PERIOD moves in its
  // period, each QUEUE_SPACING cycles after the one before, and the rest
  // from cycle MOVE_FIRST_START of the next updates, which come one period
  // apart and run with every lane
  localparam int unsigned QUEUE_PER_PERIOD = 7;
  localparam int unsigned QUEUE_SPACING = 510;

  function automatic void check_queue();
    int unsigned first_update;
    checks += 2;
    if (move_starts.size() <= QUEUE_PER_PERIOD) begin
      fail($sformatf(
           "queue of %0d moves, more than %0d needed", move_starts.size(), QUEUE_PER_PERIOD));
      return;
    end
    first_update = move_starts[0] - MOVE_FIRST_START;
    foreach (move_starts[k]) begin
      int unsigned expected;
      expected = first_update + (k / QUEUE_PER_PERIOD) * TRACK_PERIOD + MOVE_FIRST_START +
          (k % QUEUE_PER_PERIOD) * QUEUE_SPACING;
      checks++;
      if (move_starts[k] != expected) begin
        fail($sformatf(
             "move %0d of the queue started in cycle %0d, expected %0d (cycle %0d of the update)",
             k + 1,
             move_starts[k],
             expected,
             expected - first_update - (k / QUEUE_PER_PERIOD) * TRACK_PERIOD
             ));
      end
    end
    for (int u = 0; u <= (move_starts.size() - 1) / QUEUE_PER_PERIOD; u++) begin
      checks++;
      if (!((first_update + u * TRACK_PERIOD) inside {update_starts[ref_lane]})) begin
        fail($sformatf(
             "no update started in cycle %0d (starts %p)",
             first_update + u * TRACK_PERIOD,
             update_starts[ref_lane]
             ));
      end
    end
    if (update_checks < 3) fail($sformatf("%0d updates checked", update_checks));
    $display("queue: %0d moves after the update of cycle %0d, the eighth in cycle %0d of the next",
             move_starts.size(), first_update,
             move_starts[QUEUE_PER_PERIOD] - first_update - TRACK_PERIOD);
  endfunction

  // A lane that passed training but is out of the good set drifts off its
  // range end. It never falls due, moves or requests a retrain, and the due
  // lanes in use move in model order with the HOLD of the model.
  task automatic run_unused();
    int unsigned limit;
    int          moves      [NUM_PHY_LANES];
    bit          expected   [NUM_PHY_LANES];
    bit          high;
    bit          reached;
    int unsigned end_cycles;
    if (unused_lane < 0 || !chosen[unused_lane].pass) begin
      fail("no passing lane to leave out of the good set");
      return;
    end
    rx_good[unused_lane] = 1'b0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      bit down;
      int distance;
      bit retrain;
      expected[p] = 1'b0;
      if (chosen[p].pass && rx_good[p]) due_rule(p, expected[p], down, distance, retrain);
    end
    high                            = plan_high[unused_lane];
    lanes[unused_lane].drift_dir    = high ? 1 : -1;
    lanes[unused_lane].drift_period = FAST_DRIFT;
    unchecked[unused_lane]          = 1'b1;
    $display("lane %0d out of the good set, drifting %s one code per %0d cycles", unused_lane,
             high ? "up" : "down", FAST_DRIFT);
    start_tracking();
    watch_start();
    model_on      = 1'b1;
    latency_check = 1'b1;
    reached       = 1'b0;
    end_cycles    = 0;
    limit         = cycle + 3 * TRACK_PERIOD + NUM_PHY_LANES * MOVE_CYCLES;
    while (cycle < limit) begin
      run_cycles(1);
      if (retrain_req) fail("retrain requested");
      if (side_margin(unused_lane, high) <= 0) begin
        reached = 1'b1;
        end_cycles++;
      end
    end
    foreach (moves[p]) moves[p] = 0;
    foreach (move_order[i]) moves[move_order[i]]++;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      checks++;
      if (moves[p] != int'(expected[p])) begin
        fail($sformatf(
             "lane %0d%s moved %0d times, %0d expected",
             p,
             rx_good[p] ? "" : " (out of use)",
             moves[p],
             expected[p]
             ));
      end
    end
    checks += 3;
    if (order_checks == 0) fail("no move order checked");
    if (!reached || end_cycles < TRACK_PERIOD) begin
      fail($sformatf(
           "lane %0d spent %0d cycles at its range end, a whole update period expected",
           unused_lane,
           end_cycles
           ));
    end
    if (move_hold !== 1'b0 || model_any_due()) fail("own HOLD or a due lane left after the moves");
    $display("%0d moves in model order, lane %0d at its range end for %0d cycles", order_checks,
             unused_lane, end_cycles);
    lanes[unused_lane].drift_dir = 0;
    tracking_check = 1'b0;
    align_check    = 1'b0;
  endtask

  // HOLD through a move, through idle and after the last move, then cleared
  // by tracking off and by a sweep start
  task automatic run_hold();
    int unsigned waited;
    start_tracking();
    watch_start();
    model_on = 1'b1;

    wait_move_start(3 * TRACK_PERIOD);
    while (cycle < mv_start + 100) run_cycles(1);
    cut_flag = 1'b1;
    @(negedge clk);
    idle_until(cycle + 3000, 1'b0);
    run_cycles(UPDATE_GAP);
    resume_checks();

    waited = 0;
    while ((move_hold || move_active || model_any_due() || waited < TRACK_PERIOD) &&
           waited < 3 * TRACK_PERIOD + NUM_PHY_LANES * MOVE_CYCLES) begin
      run_cycles(1);
      waited++;
      if (retrain_req) fail("retrain requested");
    end

    // Tracking off in a move
    train_planned(1'b0);
    start_tracking();
    watch_start();
    wait_move_start(2 * TRACK_PERIOD);
    while (cycle < mv_start + 50) run_cycles(1);
    @(negedge clk);
    track_en       = 1'b0;
    cut_flag       = 1'b1;
    tracking_check = 1'b0;
    align_check    = 1'b0;
    phy_step();
    run_cycles(4);

    // Sweep start with lanes due, before their first move
    train_planned(1'b0);
    start_tracking();
    watch_start();
    waited = 0;
    while (!move_hold && waited < 2 * TRACK_PERIOD) begin
      run_cycles(1);
      waited++;
    end
    watch_updates = 1'b0;
    train(1'b1, 1'b1);
    run_cycles(4);

    checks += 4;
    $display(
        "own HOLD high in %0d idle cycles, falls after a move %0d, tracking off %0d, sweep %0d",
        hold_idle_cycles, hold_falls_move, hold_falls_track, hold_falls_sweep);
    if (hold_idle_cycles == 0) fail("own HOLD never high in idle");
    if (hold_falls_move == 0) fail("own HOLD never fell after the last move");
    if (hold_falls_track == 0) fail("own HOLD never cleared by tracking off");
    if (hold_falls_sweep == 0) fail("own HOLD never cleared by a sweep start");
    tracking_check = 1'b0;
    align_check    = 1'b0;
  endtask

  // One round of the urgency test: count lanes near their range ends, at
  // random or at the given lane numbers, every other lane in the middle,
  // then tracking. Once they are due they wait through an idle period, as
  // they would for an idle partner, and then move. The model checks
  // o_move_urgent in every cycle, and the round checks that the urgency was
  // seen, or never seen, while a lane was due.
  task automatic urgent_round(input string label, input int count, input int lane[2],
                              input int distance[2], input bit high[2], input bit urgent);
    int          order  [NUM_PHY_LANES];
    int unsigned limit;
    int unsigned waited;
    foreach (order[i]) order[i] = i;
    order.shuffle();
    if (lane[0] >= 0) begin
      order[0] = lane[0];
      order[1] = lane[1];
    end
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      plan_distance[p] = 0;
      plan_span[p]     = 0;
      plan_high[p]     = 1'b0;
    end
    for (int i = 0; i < count; i++) begin
      plan_distance[order[i]] = distance[i];
      plan_high[order[i]]     = high[i];
    end
    ref_lane = -1;
    for (int p = NUM_PHY_LANES - 1; p >= 0; p--) begin
      if (plan_distance[p] == 0) begin
        place_middle(p);
        if (ref_lane < 0) ref_lane = p;
      end else begin
        place_near_end(p, plan_distance[p], plan_high[p]);
        $display("%s: lane %0d with its near %s edge at code %0d", label, p,
                 plan_high[p] ? "high" : "low",
                 plan_high[p] ? NUM_CODES - 1 - plan_distance[p] : plan_distance[p]);
      end
    end

    train_planned(1'b0);
    start_tracking();
    watch_start();
    model_on         = 1'b1;
    urgent_cycles    = 0;
    hold_only_cycles = 0;
    waited           = 0;
    while (!move_hold && waited < 2 * TRACK_PERIOD) begin
      run_cycles(1);
      waited++;
    end
    checks++;
    if (!move_hold) fail($sformatf("%s: no lane due", label));
    idle_until(cycle + URGENT_IDLE, 1'b1);
    run_cycles(UPDATE_GAP);
    resume_checks();
    limit = cycle + 2 * TRACK_PERIOD + count * MOVE_CYCLES;
    while (cycle < limit) begin
      run_cycles(1);
      if (retrain_req) fail($sformatf("%s: retrain requested", label));
    end

    checks += 3;
    $display("%s: urgent HOLD in %0d cycles, HOLD without urgency in %0d", label, urgent_cycles,
             hold_only_cycles);
    if (urgent && urgent_cycles == 0) fail($sformatf("%s: urgent HOLD never high", label));
    if (!urgent && urgent_cycles != 0) begin
      fail($sformatf("%s: urgent HOLD high in %0d cycles", label, urgent_cycles));
    end
    if (urgent_cycles + hold_only_cycles == 0) fail($sformatf("%s: own HOLD never high", label));
    if (move_hold !== 1'b0 || model_any_due()) fail($sformatf("%s: a lane still due", label));
  endtask

  // Single due lanes on both sides of the urgency distance at each range
  // end, then pairs of due lanes that are not near their ends: neighbours,
  // the two top lanes, the two outer lanes and a pair at random
  task automatic run_urgent();
    int pairs[4][2] = '{'{2, 3}, '{16, 17}, '{0, 17}, '{-1, -1}};
    urgent_round("L=4", 1, '{-1, -1}, '{4, 0}, '{1'b0, 1'b0}, 1'b0);
    urgent_round("L=3", 1, '{-1, -1}, '{3, 0}, '{1'b0, 1'b0}, 1'b1);
    urgent_round("H=123", 1, '{-1, -1}, '{4, 0}, '{1'b1, 1'b0}, 1'b0);
    urgent_round("H=124", 1, '{-1, -1}, '{3, 0}, '{1'b1, 1'b0}, 1'b1);
    foreach (pairs[i]) begin
      string label;
      label = (pairs[i][0] < 0) ? "two lanes" :
          $sformatf("lanes %0d and %0d", pairs[i][0], pairs[i][1]);
      urgent_round(label, 2, pairs[i], '{5, 5}, '{1'b0, 1'b1}, 1'b1);
      checks++;
      if (hold_only_cycles == 0)
        fail($sformatf("%s: no HOLD without urgency after the first move", label));
    end
    tracking_check = 1'b0;
    align_check    = 1'b0;
  endtask

  // Every lane due at once while the drift goes on: every lane moves once,
  // and no edge reaches its range end first
  task automatic run_batch(input int unsigned n);
    int          moves       [NUM_PHY_LANES];
    int          worst;
    int          worst_start;
    int unsigned first_hold;
    int unsigned batch_end;
    int unsigned seen_moves;
    start_tracking();
    worst       = NUM_CODES;
    worst_start = NUM_CODES;
    first_hold  = 0;
    batch_end   = 0;
    seen_moves  = 0;
    foreach (moves[p]) moves[p] = 0;
    for (int c = 0; c < n; c++) begin
      run_cycles(1);
      if (retrain_req) fail("retrain requested");
      if (move_hold && first_hold == 0) first_hold = cycle;
      if (move_order.size() > seen_moves) begin
        int p;
        p = move_order[move_order.size()-1];
        seen_moves++;
        moves[p]++;
        if (side_margin(p, move_down) < worst_start) worst_start = side_margin(p, move_down);
      end
      if (batch_end == 0 && moves_done == NUM_PHY_LANES && !move_active) batch_end = cycle;
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (chosen[p].pass && moves[p] == 0) begin
          int margin;
          margin = side_margin(p, plan_high[p]);
          if (margin < worst) worst = margin;
          checks++;
          if (margin <= 0) fail($sformatf("lane %0d reached the range end before its move", p));
        end
      end
      checks++;
      if (first_hold != 0 && batch_end == 0 && !move_hold) fail("own HOLD fell inside the batch");
      if (batch_end != 0 && cycle == batch_end + 1 && move_hold) begin
        fail("own HOLD still high after the last move");
      end
    end
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      checks++;
      if (chosen[p].pass && moves[p] != 1) fail($sformatf("lane %0d moved %0d times", p, moves[p]));
    end
    checks++;
    if (batch_end == 0) fail("batch of moves not finished");
    $display(
        "batch: own HOLD from cycle %0d to %0d, worst edge %0d codes from the end, %0d at a move start",
        first_hold, batch_end, worst, worst_start);
    tracking_check = 1'b0;
    align_check    = 1'b0;
  endtask

  // A move cut by idle returns to its old copy and is made again after the
  // exit. Idle in the cycle of a committed return lets the move complete.
  task automatic idle_cut();
    cut_check    = 1'b1;
    cut_lane     = mv_lane;
    cut_code     = mv_code;
    cut_complete = (cut == "idle_return");
    if (cut_complete) begin
      cut_flag = 1'b0;
    end else begin
      idle_cut_lane  = mv_lane;
      idle_cut_cycle = cycle;
    end
    idle_until(cycle + $urandom_range(4000, 2000), 1'b1);
    run_cycles(UPDATE_GAP);
    resume_checks();
  endtask

  // Outputs stay idle after a reset until a sweep is started
  task automatic check_idle(input int unsigned n);
    for (int c = 0; c < n; c++) begin
      run_cycles(1);
      checks++;
      if (sweep_done !== 1'b0 || lane_pass !== '0 || retrain_req !== 1'b0 ||
          move_active !== 1'b0) begin
        fail($sformatf("output active %0d cycles after reset without a sweep", c + 1));
      end
    end
  endtask

  function automatic bit wide_mode();
    return (mode == "due" && due_set == "wide_ends") || mode == "wide_drift";
  endfunction

  function automatic bit move_mode();
    return mode inside {"move_down", "move_up", "move_both", "move_wide", "move_many", "edge_wait"};
  endfunction

  // Lanes that drift up towards a move down
  function automatic bit drifts_up(input int p);
    if (mode == "move_up") return 1'b0;
    if (mode == "move_both") return (p % 2) == 0;
    return 1'b1;
  endfunction

  task automatic place_eye(input int p);
    lane_model l;
    l = lanes[p];
    do begin
      case (mode)
        "near_ends": begin
          // Centre within 6 codes of a UI boundary, so one copy hugs an end
          l.width = $urandom_range(40, 14);
          l.centre = ($urandom_range(1) ? $urandom_range(6, 1) : $urandom_range(63, 58)) * SUB +
              $urandom_range(SUB - 1);
        end
        "wide": begin
          // Wide eye whose chosen copy sits near one end, drifting toward it
          l.width  = $urandom_range(60, 40);
          l.centre = $urandom_range(63) * SUB + $urandom_range(SUB - 1);
        end
        "move_down", "move_up", "move_both": begin
          // Trained copy centred near code 91 or 37, its far edge about ten
          // codes from the guard
          l.width = $urandom_range(50, 44);
          l.centre = (drifts_up(p) ? $urandom_range(28, 26) : $urandom_range(38, 36)) * SUB +
              $urandom_range(SUB - 1);
        end
        "move_wide": begin
          // Copy one UI lower reaches the low guard. The near edges span at
          // most 59 codes, so every lane falls due before it reaches the end,
          // and with a pitch error the copy lies lower than the due rule
          // expects, so the copy check refuses it.
          l.width      = 60;
          l.mon_offset = $urandom_range(2) - 1;
          l.centre     = $urandom_range(25, 23) * SUB + $urandom_range(SUB - 1);
        end
        "idle", "track": begin
          // Chosen copy centred within 8 codes of code 64, so the edges stay
          // clear of the guards through the drift of the whole test
          l.width = $urandom_range(40, 16);
          l.centre = ($urandom_range(1) ? $urandom_range(6, 1) : $urandom_range(63, 58)) * SUB +
              $urandom_range(SUB - 1);
        end
        "move_many": begin
          l.width      = 46;
          l.centre     = 27 * SUB + 5;
          l.mon_offset = 0;
        end
        default: begin
          l.width  = $urandom_range(48, 10);
          l.centre = $urandom_range(63) * SUB;
        end
      endcase
    end while (marginal(
        p
    ));
  endtask

  task automatic setup_lanes();
    phy_mask_t dead;
    dead   = '0;
    silent = '0;
    for (int k = 0; k < dead_lanes; k++) dead[$urandom_range(NUM_PHY_LANES-1)] = 1'b1;
    lane_enable = '1;
    for (int k = 0; k < disabled_lanes; k++) lane_enable[$urandom_range(NUM_PHY_LANES-1)] = 1'b0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      lanes[p].mon_offset = $urandom_range(8) - 4;
      lanes[p].latency    = $urandom_range(CODE_LATENCY, 1);
      lanes[p].drift_dir  = 0;
      lanes[p].pitch      = int'(UI_SUB) + pitch_error * int'(SUB);
      if (dead[p]) begin
        lanes[p].width  = 0;
        lanes[p].centre = 0;
      end else begin
        place_eye(p);
      end
    end
    if (dead_lanes > 1) silent[$urandom_range(NUM_PHY_LANES-1)] = 1'b1;
    gapped = '0;
    for (int tries = 0, count = 0; count < valid_gaps; tries++) begin
      int      p;
      choice_t choice;
      if (tries == 1000) $fatal(1, "too few passing lanes for %0d with gaps", valid_gaps);
      p      = $urandom_range(NUM_PHY_LANES - 1);
      choice = model_choice(p);
      if (!gapped[p] && choice.pass) begin
        gapped[p] = 1'b1;
        count++;
        $display("lane %0d: RX valid low one cycle in %0d", p, VALID_GAP_PERIOD);
      end
    end
    $display("lane  centre  width  mon_off  latency  enabled");
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      $display("%4d  %6.2f  %5d  %7d  %7d  %7b", p, real'(lanes[p].centre) / SUB, lanes[p].width,
               lanes[p].mon_offset, lanes[p].latency, lane_enable[p]);
    end
  endtask

  // Drift of one code per DRIFT_CYCLES. In the wide-eye mode every lane
  // drifts toward the end nearest its chosen copy.
  task automatic set_drift();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (mode inside {"static", "due", "edge_wait", "rule"}) begin
        lanes[p].drift_dir = 0;
      end else if (mode == "batch") begin
        lanes[p].drift_dir = plan_high[p] ? 1 : -1;
      end else if (mode == "wide_drift") begin
        lanes[p].drift_dir = (plan_distance[p] == 0) ? 0 : (plan_high[p] ? 1 : -1);
      end else if (move_mode()) begin
        lanes[p].drift_dir = drifts_up(p) ? 1 : -1;
      end else if (mode == "wide" && chosen[p].pass) begin
        lanes[p].drift_dir = (chosen[p].lo < NUM_CODES - 1 - chosen[p].hi) ? -1 : 1;
      end else begin
        lanes[p].drift_dir = $urandom_range(1) ? 1 : -1;
      end
    end
  endtask

  task automatic run_cycles(input int unsigned n);
    repeat (n) begin
      @(negedge clk);
      phy_step();
    end
  endtask

  // Training of static eyes under bit errors. A lane is whole when it passes
  // as the model does, on the model's copy, with both eyes as the model finds
  // them. A damaged lane failed, trained on another copy or has a split data
  // or monitor eye. With expect_damage at least one lane must be damaged,
  // else none may be, and every passing lane must hold its data code within
  // one code of the modelled centre. No lane may report a data eye wider than
  // the one it sits in.
  bit          expect_damage;
  int unsigned damaged_lanes;

  function automatic void check_training_with_errors();
    int lanes_failed;
    int lanes_moved;
    int lanes_split;
    int lanes_off;
    lanes_failed = 0;
    lanes_moved  = 0;
    lanes_split  = 0;
    lanes_off    = 0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      int    copy;
      int    lo;
      int    hi;
      int    offset;
      int    exp_mon;
      string damage;
      checks++;
      if (lane_pass[p] && !chosen[p].pass) begin
        fail($sformatf("lane %0d passed without an eye in the model", p));
        continue;
      end
      if (!chosen[p].pass) continue;
      damage  = "";
      exp_mon = (chosen[p].mon_lo + chosen[p].mon_hi) / 2;

      // Failed, or trained outside the model's copy
      if (!lane_pass[p]) begin
        lanes_failed++;
        damage = "failed";
      end else if (!lanes[p].in_eye(int'(data_code[p]), copy)) begin
        lanes_moved++;
        damage = $sformatf("data code %0d outside every eye", data_code[p]);
      end else if (copy != chosen[p].copy) begin
        lanes_moved++;
        damage = $sformatf("trained on copy %0d, model copy %0d", copy, chosen[p].copy);
      end

      // Whole eyes
      if (lane_pass[p] && lanes[p].in_eye(int'(data_code[p]), copy)) begin
        lanes[p].window(copy, lo, hi);
        checks++;
        if (int'(eye_lo[p]) < lo || int'(eye_hi[p]) > hi) begin
          fail($sformatf(
               "lane %0d eye %0d..%0d wider than its copy's %0d..%0d",
               p,
               eye_lo[p],
               eye_hi[p],
               lo,
               hi
               ));
        end else if (damage == "" && (int'(eye_lo[p]) != lo || int'(eye_hi[p]) != hi)) begin
          lanes_split++;
          damage = $sformatf("data eye %0d..%0d of %0d..%0d", eye_lo[p], eye_hi[p], lo, hi);
        end else if (damage == "" && int'(mon_code[p]) != exp_mon) begin
          lanes_split++;
          damage = $sformatf("monitor code %0d, eye centre %0d", mon_code[p], exp_mon);
        end
      end

      // Data code near the centre of the model's copy
      if (lane_pass[p]) begin
        offset = int'(data_code[p]) * int'(SUB) -
            (lanes[p].centre + chosen[p].copy * lanes[p].pitch);
        checks++;
        if (offset > int'(SUB) || offset < -int'(SUB)) begin
          lanes_off++;
          if (damage == "") damage = "eyes whole";
          damage = $sformatf(
              "%s, data code %0d is %0d/%0d codes from the centre",
              damage,
              data_code[p],
              offset,
              SUB
          );
        end
      end

      if (damage != "") begin
        $display("cycle %0d: lane %0d %s", cycle, p, damage);
        if (!expect_damage) fail($sformatf("lane %0d damaged by bit errors: %s", p, damage));
      end
    end
    damaged_lanes += lanes_failed + lanes_moved + lanes_split;
    $display("cycle %0d: %0d lanes failed, %0d on another copy, %0d split, %0d off centre", cycle,
             lanes_failed, lanes_moved, lanes_split, lanes_off);
    checks++;
    if (expect_damage && lanes_failed + lanes_moved + lanes_split == 0) begin
      fail($sformatf("no lane failed or split at a mismatch limit of %0d", mismatch_limit));
    end
  endfunction

  // Sweep, then compare the result with the training model. With
  // keep_track the sweep starts while tracking is still enabled.
  task automatic train(input bit exact, input bit keep_track = 1'b0);
    int unsigned waited;
    tracking_check = 1'b0;
    align_check    = 1'b0;
    cut_flag       = 1'b1;
    if (!keep_track) track_en = 1'b0;
    prbs_mode = 1'b1;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      chosen[p]      = model_choice(p);
      open_choice[p] = !exact && lane_enable[p] && !silent[p] && lanes[p].width > 0 && marginal(p);
    end
    @(negedge clk);
    sweep_start  = 1'b1;
    sweep_origin = cycle;
    phy_step();
    @(negedge clk);
    sweep_start = 1'b0;
    track_en    = 1'b0;
    phy_step();
    waited = 2;
    while (!sweep_done && waited < TRAIN_BOUND) begin
      run_cycles(1);
      waited++;
    end
    checks++;
    if (!sweep_done) begin
      fail($sformatf("sweep not done after %0d cycles", TRAIN_BOUND));
      return;
    end
    $display("cycle %0d: sweep done after %0d cycles", cycle, waited);
    if (exact && ber > 0.0) begin
      check_training_with_errors();
      return;
    end
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      checks++;
      // After drift the eye may sit where the choice is open; follow the DUT
      if (open_choice[p]) begin
        $display("cycle %0d: lane %0d eye is marginal, pass %0b", cycle, p, lane_pass[p]);
        chosen[p].pass = lane_pass[p];
      end
      if (lane_pass[p] !== chosen[p].pass) begin
        fail($sformatf(
             "lane %0d pass %0b expected %0b (model copy %0d, %0d..%0d, centre %0d/%0d)",
             p,
             lane_pass[p],
             chosen[p].pass,
             chosen[p].copy,
             chosen[p].lo,
             chosen[p].hi,
             lanes[p].centre,
             SUB
             ));
        continue;
      end
      if (!chosen[p].pass) continue;
      if (!exact) begin
        // Drift moved the eye during the sweep: the data code must be in the
        // copy the model chose at the start, or in any copy if that choice
        // was open.
        int copy;
        checks++;
        if (!lanes[p].in_eye(int'(data_code[p]), copy)) begin
          fail($sformatf("lane %0d trained code %0d outside every eye", p, data_code[p]));
          continue;
        end
        if (!open_choice[p] && copy != chosen[p].copy) begin
          fail($sformatf("lane %0d trained on copy %0d, expected %0d", p, copy, chosen[p].copy));
        end
        chosen[p].copy = copy;
      end else begin
        int exp_code;
        int exp_mon;
        exp_code = (chosen[p].lo + chosen[p].hi) / 2;
        exp_mon  = (chosen[p].mon_lo + chosen[p].mon_hi) / 2;
        checks += 4;
        if (data_code[p] != code_t'(exp_code)) begin
          fail($sformatf("lane %0d data code %0d expected %0d", p, data_code[p], exp_code));
        end
        if (mon_code[p] != code_t'(exp_mon)) begin
          fail($sformatf("lane %0d monitor code %0d expected %0d", p, mon_code[p], exp_mon));
        end
        if (eye_lo[p] != code_t'(chosen[p].lo) || eye_hi[p] != code_t'(chosen[p].hi)) begin
          fail($sformatf(
               "lane %0d eye %0d..%0d expected %0d..%0d",
               p,
               eye_lo[p],
               eye_hi[p],
               chosen[p].lo,
               chosen[p].hi
               ));
        end
      end
    end
  endtask

  task automatic start_tracking();
    prbs_mode = 1'b0;
    if (track_ber > 0.0 && ber != track_ber) begin
      ber = track_ber;
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        bit_gap[p][0] = error_gap();
        bit_gap[p][1] = error_gap();
      end
    end
    @(negedge clk);
    track_en = 1'b1;
    start_tracking_reference();
    tracking_check = 1'b1;
    align_check    = 1'b1;
    phy_step();
  endtask

  // Planned cut of a move: during the copy walk or after the switch
  function automatic bit cut_now();
    if (!cut_armed || !mv_open) return 1'b0;
    if (cut == "idle_return") return move_to_data && move_commit;
    if (cut inside {"track_walk", "reset_walk", "idle_walk"}) return cycle == mv_start + 200;
    return mv_switched && cycle == mv_switch + 20;
  endfunction

  task automatic do_cut();
    cut_armed = 1'b0;
    cut_flag  = 1'b1;
    $display("cycle %0d: %s in the move of lane %0d", cycle, cut, mv_lane);
    case (cut)
      "idle_walk", "idle_switch", "idle_return": begin
        idle_cut();
      end
      "track_walk", "track_switch": begin
        track_en       = 1'b0;
        tracking_check = 1'b0;
        align_check    = 1'b0;
        run_cycles(20);
        checks++;
        if (move_active) fail("move still active after tracking stopped");
        train(1'b0);
      end
      "sweep_switch": begin
        train(1'b0, 1'b1);
      end
      default: begin
        rst_n          = 1'b0;
        tracking_check = 1'b0;
        align_check    = 1'b0;
        phy_step();
        @(negedge clk);
        rst_n = 1'b1;
        phy_step();
        checks++;
        if (move_active !== 1'b0 || sweep_done !== 1'b0 || retrain_req !== 1'b0) begin
          fail("move or training state survived the reset");
        end
        train(1'b0);
      end
    endcase
  endtask

  // Traffic with drift. Every retrain request must be explained: a failed
  // move in the cycle before, or an edge at a range end. An edge closer to
  // the range end than the due distance must lead to a move or a retrain.
  task automatic track(input int unsigned n);
    start_tracking();
    for (int c = 0; c < n; c++) begin
      @(negedge clk);
      phy_step();
      if (cut_now()) begin
        do_cut();
        if (!idle_cut_mode()) start_tracking();
        continue;
      end
      // Every lane is due at one code from its range end. The last lane of
      // the tie drifts off the end while the others move.
      if (mode == "edge_wait" && mv_open && !fast_started) begin
        fast_started                  = 1'b1;
        lanes[fast_lane].drift_dir    = plan_high[fast_lane] ? 1 : -1;
        lanes[fast_lane].drift_period = FAST_DRIFT;
        unchecked[fast_lane]          = 1'b1;
        $display("cycle %0d: lane %0d drifts one code per %0d cycles", cycle, fast_lane,
                 FAST_DRIFT);
      end
      if (retrain_req) begin
        checks++;
        if (retrain_move) begin
          move_retrains++;
          if (mode == "wide_drift") fail("move-fail retrain of a wide eye drifting to its end");
          if (last_fail_cycle + 1 != cycle) fail("move-fail retrain without a failed move");
        end else begin
          bit near;
          near = 1'b0;
          edge_retrains++;
          // The fast lane is still queued behind the lanes that tie with it
          if (fast_started && !(fast_lane inside {move_order})) edge_in_queue++;
          for (int p = 0; p < NUM_PHY_LANES; p++) begin
            if (chosen[p].pass && end_margin(p) <= 1) near = 1'b1;
          end
          if (!near) fail("eye-edge retrain with every edge clear of the range ends");
        end
        if (no_retrain) fail("retrain requested");
        retrains_seen++;
        $display("cycle %0d: retrain requested (%s), sweeping again", cycle,
                 retrain_move ? "move failed" : "eye edge");
        lanes[fast_lane].drift_period = DRIFT_CYCLES;
        run_cycles(20);
        train(1'b0);
        unchecked[fast_lane] = 1'b0;
        start_tracking();
      end else begin
        // Only a lane whose move gains room must move
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          bit gains;
          gains = chosen[p].pass && move_gains(p, side_margin(p, 1'b1) < side_margin(p, 1'b0));
          if (gains && !unchecked[p] && end_margin(
                  p
              ) < int'(DUE_DISTANCE) && !(mv_open && mv_lane == p)) begin
            need_cycles[p]++;
          end else begin
            need_cycles[p] = 0;
          end
          checks++;
          if (need_cycles[p] > MOVE_BOUND) begin
            fail($sformatf("lane %0d edge inside the guard without a move or retrain", p));
            need_cycles[p] = 0;
          end
        end
      end
    end
    tracking_check = 1'b0;
    align_check    = 1'b0;
  endtask

  // ==========================================================================
  // Directed steps of the pass rule
  // ==========================================================================

  // Walk steps that take the errors in a tracking update, each inside the
  // monitor eye: step 5 is two codes above the low edge and step 8 two codes
  // below the high edge
  localparam int unsigned TRACK_SPAN = 3;
  localparam int unsigned WALK_STEPS = 2 * TRACK_SPAN + 1;
  localparam int unsigned RULE_LOW_STEP = 5;
  localparam int unsigned RULE_HIGH_STEP = 8;
  localparam int unsigned SETTLE_CYCLE = 360;

  function automatic int rule_step(input int p);
    if (rule_phase == "sweep") return rule_code[p];
    return rule_high[p] ? int'(RULE_HIGH_STEP) : int'(RULE_LOW_STEP);
  endfunction

  function automatic bit rule_case_passes(input int p);
    return rule_pass(rule_words(rule_case[p]), rule_case[p] == RULE_INVALID);
  endfunction

  // Code of the lane's step that takes the errors
  function automatic int rule_step_code(input int p);
    if (rule_phase == "sweep") return rule_code[p];
    if (rule_high[p])
      return chosen[p].mon_hi + int'(RULE_HIGH_STEP) - int'(WALK_STEPS) - int'(TRACK_SPAN);
    return chosen[p].mon_lo + int'(RULE_LOW_STEP) - int'(TRACK_SPAN);
  endfunction

  // Sweep cases on three lanes each. Tracking cases, with each walk, on one
  // lane each, and the last six lanes clean.
  function automatic void plan_rule_cases();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      rule_case[p]         = RULE_NONE;
      rule_on_mon[p]       = (p % 6) >= 3;
      rule_high[p]         = (rule_phase == "sweep") ? ((p / 6) % 2 == 1) : (p >= 6);
      rule_code[p]         = -1;
      rule_words_sent[p]   = 0;
      rule_invalid_sent[p] = 0;
      if (rule_phase == "sweep" || p < 12) rule_case[p] = rule_case_e'(1 + p % 3);
    end
  endfunction

  // Sweep, data sampler: one copy with the monitor on the same codes, as
  // wide as min_width, so a failed step at its low or high edge code drops
  // it. Sweep, monitor: copies at 6..59 and 70..123, monitor offset 4. The
  // lower copy's run starts at code 2, where only the monitor passes, so the
  // upper copy, clear of the ends, is chosen unless the monitor step at code
  // 2 fails. The lower copy is nearer code 64 and wins once its run starts
  // at code 3.
  task automatic place_rule_lanes();
    lane_enable = '1;
    silent      = '0;
    gapped      = '0;
    plan_rule_cases();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      lane_model l;
      int        lo;
      int        hi;
      l           = lanes[p];
      l.drift_dir = 0;
      if (rule_phase != "sweep") begin
        do place_middle(p); while (marginal(p));
        continue;
      end
      if (!rule_on_mon[p]) begin
        l.mon_offset = 0;
        l.width      = 23;
        l.centre     = 64 * SUB;
        l.copy_dead  = 1'b1;
        l.live_copy  = 0;
        l.window(0, lo, hi);
        rule_code[p] = rule_high[p] ? hi : lo;
        min_width    = code_t'(hi - lo + 1);
      end else begin
        l.mon_offset = 4;
        l.width      = 55;
        l.centre     = 32 * SUB + SUB / 2;
        rule_code[p] = 2;
        l.window(0, lo, hi);
        if (lo != 6 || hi != 59) $fatal(1, "lane %0d placed at %0d..%0d, not at 6..59", p, lo, hi);
      end
    end

    // The model takes a failed step as a closed code of its sampler
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      bit invalid;
      invalid            = (rule_case[p] == RULE_INVALID);
      sweep_fail_data[p] = -1;
      sweep_fail_mon[p]  = -1;
      if (rule_phase == "sweep" && !rule_case_passes(p)) begin
        if (invalid || !rule_on_mon[p]) sweep_fail_data[p] = rule_code[p];
        if (invalid || rule_on_mon[p]) sweep_fail_mon[p] = rule_code[p];
      end
    end
    $display("lane  centre  width  mon_off  case           sampler  step  mismatches  passes");
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      $display("%4d  %6.2f  %5d  %7d  %-13s  %7s  %4d  %10d  %6b", p, real'(lanes[p].centre) / SUB,
               lanes[p].width, lanes[p].mon_offset, rule_case[p].name(),
               rule_on_mon[p] ? "monitor" : "data", rule_step(p), rule_words(rule_case[p]),
               rule_case_passes(p));
    end
  endtask

  // Once a cycle, on the words of the cycle. The step's code is checked at
  // both ends of the step, so a slip of the timing fails instead of moving
  // the errors.
  function automatic void rule_inject();
    for (int p = 0; p < lane_count; p++) begin
      int unsigned first;
      int          word;
      int          code;
      if (rule_case[p] == RULE_NONE) continue;
      if (rule_phase == "sweep") begin
        first = sweep_origin + SWEEP_START_DELAY + rule_code[p] * SWEEP_STEP_CYCLES;
        code  = int'(data_code[p]);
        if (cycle == first || cycle == first + SWEEP_STEP_CYCLES - 1) begin
          checks++;
          if (code != rule_code[p] || int'(mon_code[p]) != rule_code[p]) begin
            fail($sformatf(
                 "lane %0d at codes %0d and %0d in sweep step %0d",
                 p,
                 code,
                 mon_code[p],
                 rule_code[p]
                 ));
          end
        end
      end else begin
        if (!chosen[p].pass || update_starts[p].size() != 1) continue;
        first = update_starts[p][0] + STEP_CYCLES * rule_step(p);
        code  = rule_step_code(p);
        if (cycle == first || cycle == first + STEP_CYCLES - 1) begin
          checks++;
          if (int'(mon_code[p]) != code) begin
            fail($sformatf("lane %0d monitor at %0d in a walk step at %0d", p, mon_code[p], code));
          end
        end
      end
      word = int'(cycle) - int'(first + CHECK_OFFSET);
      if (word >= 0 && word < rule_words(rule_case[p])) begin
        if (rule_on_mon[p]) mon_word[p][0] = !mon_word[p][0];
        else rx_word[p][0] = !rx_word[p][0];
        rule_words_sent[p]++;
      end
      if (rule_case[p] == RULE_INVALID && word == 0) begin
        rx_valid[p] = 1'b0;
        rule_invalid_sent[p]++;
      end
    end
  endfunction

  function automatic void check_rule_sent();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      int words;
      int invalid;
      words   = rule_words(rule_case[p]);
      invalid = int'(rule_case[p] == RULE_INVALID);
      checks++;
      if (rule_words_sent[p] != words || rule_invalid_sent[p] != invalid) begin
        fail($sformatf(
             "lane %0d sent %0d mismatched and %0d invalid words, not %0d and %0d",
             p,
             rule_words_sent[p],
             rule_invalid_sent[p],
             words,
             invalid
             ));
      end
    end
  endfunction

  // A failed walk step inside the monitor eye moves the measured edge past
  // it, and the reported data edge by the same amount
  task automatic check_rule_edges(input int unsigned start, input bit errors_in);
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      int lo;
      int hi;
      if (!chosen[p].pass) continue;
      lo = chosen[p].lo;
      hi = chosen[p].hi;
      if (errors_in && !rule_case_passes(p)) begin
        if (rule_high[p]) hi = rule_step_code(p) - 1 + lanes[p].mon_offset;
        else lo = rule_step_code(p) + 1 + lanes[p].mon_offset;
      end
      checks++;
      if (int'(eye_lo[p]) != lo || int'(eye_hi[p]) != hi) begin
        fail($sformatf(
             "lane %0d eye %0d..%0d after the update of cycle %0d, not %0d..%0d",
             p,
             eye_lo[p],
             eye_hi[p],
             start,
             lo,
             hi
             ));
      end
    end
  endtask

  // Errors in the first tracking update, then a clean one that must find
  // the eyes again
  task automatic run_rule_track();
    int unsigned start;
    start_tracking();
    tracking_check = 1'b0;
    watch_start();
    ref_lane = -1;
    for (int p = NUM_PHY_LANES - 1; p >= 0; p--) if (chosen[p].pass) ref_lane = p;
    if (ref_lane < 0) begin
      fail("no lane passed");
      return;
    end
    rule_armed = 1'b1;
    for (int u = 0; u < 2; u++) begin
      next_update(last_start(), start);
      while (cycle < start + SETTLE_CYCLE) begin
        run_cycles(1);
        if (retrain_req) fail("retrain requested");
      end
      check_rule_edges(start, u == 0);
    end
    rule_armed  = 1'b0;
    align_check = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("track_cycles=%d", track_cycles));
    void'($value$plusargs("dead_lanes=%d", dead_lanes));
    void'($value$plusargs("disabled_lanes=%d", disabled_lanes));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("min_width=%d", min_width_arg));
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    void'($value$plusargs("pitch_error=%d", pitch_error));
    void'($value$plusargs("fault=%s", fault));
    void'($value$plusargs("fault_count=%d", fault_count));
    void'($value$plusargs("cut=%s", cut));
    void'($value$plusargs("idle_case=%s", idle_case));
    void'($value$plusargs("due_set=%s", due_set));
    void'($value$plusargs("min_moves=%d", min_moves));
    void'($value$plusargs("min_fails=%d", min_fails));
    void'($value$plusargs("ber=%f", ber));
    void'($value$plusargs("track_ber=%f", track_ber));
    void'($value$plusargs("mismatch_limit=%d", mismatch_limit_arg));
    void'($value$plusargs("valid_gaps=%d", valid_gaps));
    void'($value$plusargs("rule_phase=%s", rule_phase));
    void'($value$plusargs("fault_words=%d", fault_words));
    expect_damage     = $test$plusargs("expect_damage");
    no_retrain        = $test$plusargs("no_retrain");
    expect_order      = $test$plusargs("expect_order");
    expect_edge       = $test$plusargs("expect_edge");
    expect_queue_wait = $test$plusargs("expect_queue_wait");

    errors            = 0;
    checks            = 0;
    cycle             = 0;
    retrains_seen     = 0;
    worst_offset_sub  = 0;
    tracking_check    = 1'b0;
    align_check       = 1'b0;
    prbs_mode         = 1'b1;
    fault_armed       = (fault != "none");
    cut_armed         = (cut != "none");
    fast_started      = 1'b0;
    retrain_pending   = 1'b0;
    queue_waits       = 0;
    mv_open           = 1'b0;
    active_hist       = '0;
    min_width         = code_t'(min_width_arg);
    mismatch_limit    = limit_t'(mismatch_limit_arg);
    damaged_lanes     = 0;
    bit_flips         = 0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      bit_gap[p][0] = (ber > 0.0) ? error_gap() : 0;
      bit_gap[p][1] = (ber > 0.0) ? error_gap() : 0;
    end
    rule_armed = 1'b0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      rule_case[p]       = RULE_NONE;
      sweep_fail_data[p] = -1;
      sweep_fail_mon[p]  = -1;
    end
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      lanes[p]      = new(p);
      on_monitor[p] = 1'b0;
      unchecked[p]  = 1'b0;
      lane_moves[p] = 0;
    end
    setup_lanes();
    if (mode inside {"due", "batch", "edge_wait", "wide_drift"}) plan_lanes();
    if (mode == "rule") place_rule_lanes();

    rst_n         = 1'b0;
    sweep_start   = 1'b0;
    track_en      = 1'b0;
    rx_good       = '1;
    pm_idle       = 1'b0;
    pm_catch_up   = 1'b0;
    low_power     = 1'b0;
    idle_quiet    = 1'b0;
    watch_updates = 1'b0;
    stop_check    = 1'b0;
    cut_check     = 1'b0;
    run_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    phy_step();
    check_idle(idle_cycles);

    // Static eyes give exact results
    rule_armed = (mode == "rule" && rule_phase == "sweep");
    train(1'b1);
    if (rule_armed) check_rule_sent();
    rule_armed = 1'b0;
    release_copies();
    set_drift();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (chosen[p].pass) order_lanes.push_back(p);
      if (fault == "no_eye") begin
        lanes[p].copy_dead = 1'b1;
        lanes[p].live_copy = chosen[p].copy;
      end
    end
    if (mode == "rule") begin
      if (errors == 0 && rule_phase == "track") begin
        run_rule_track();
        check_rule_sent();
      end
    end else if (errors == 0 && mode == "idle") run_idle_cases();
    else if (errors == 0 && mode == "due" && due_set == "hold") run_hold();
    else if (errors == 0 && mode == "due" && due_set == "urgent") run_urgent();
    else if (errors == 0 && mode == "due" && due_set == "unused") run_unused();
    else if (errors == 0 && mode == "due") run_due();
    else if (errors == 0 && mode == "batch") run_batch(track_cycles);
    else if (errors == 0 && !expect_damage) track(track_cycles);

    // Reset under traffic, then a sweep in the first cycle after it
    for (int r = 0; r < resets && errors == 0; r++) begin
      @(negedge clk);
      rst_n = 1'b0;
      phy_step();
      @(negedge clk);
      rst_n = 1'b1;
      phy_step();
      checks++;
      if (sweep_done !== 1'b0 || lane_pass !== '0 || retrain_req !== 1'b0) begin
        fail("training state survived the reset");
      end
      check_idle(idle_cycles);
      for (int p = 0; p < NUM_PHY_LANES; p++) lanes[p].drift_dir = 0;
      train(1'b1);
      set_drift();
      track(track_cycles / 2);
    end

    // Scenario outcomes
    checks += 5;
    if (moves_done < min_moves)
      fail($sformatf("%0d moves done, %0d expected", moves_done, min_moves));
    if (moves_failed < min_fails) begin
      fail($sformatf("%0d moves failed, %0d expected", moves_failed, min_fails));
    end
    if (fault_armed) fail($sformatf("fault %s never met a move", fault));
    if (cut != "none" && cut != "idle_return" && moves_cut == 0) begin
      fail($sformatf("%s never cut a move", cut));
    end
    if (idle_cut_lane >= 0 && !idle_cut_redone) begin
      fail($sformatf("lane %0d did not move again after idle cut its move", idle_cut_lane));
    end
    if (mode == "idle") begin
      $display("catch-up cases by updates due: %p", catch_up_counts);
      foreach (catch_up_counts[k]) begin
        if (idle_case == "due" && catch_up_counts[k] == 0)
          fail($sformatf("no case with %0d due", k));
      end
    end
    if (expect_edge && edge_in_queue == 0) fail("no eye-edge retrain while lanes waited to move");
    if (expect_queue_wait && queue_waits == 0)
      fail("no retrain request while lanes waited to move");
    if (mode == "wide_drift") begin
      checks += 2;
      if (edge_retrains == 0) fail("no wide eye reached its range end");
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (plan_span[p] == 60 && lane_moves[p] != 0) begin
          fail($sformatf("lane %0d moved although no move gains room", p));
        end
      end
    end
    if (expect_order) begin
      checks++;
      if (move_order.size() < order_lanes.size()) begin
        fail($sformatf("%0d moves, %0d lanes due", move_order.size(), order_lanes.size()));
      end else begin
        foreach (order_lanes[i]) begin
          if (move_order[i] != order_lanes[i]) begin
            fail($sformatf(
                 "move %0d was lane %0d, expected lane %0d", i, move_order[i], order_lanes[i]));
          end
        end
      end
    end

    $display("RESULT moves %0d done, %0d failed, %0d cut; %0d move-fail and %0d eye-edge retrains",
             moves_done, moves_failed, moves_cut, move_retrains, edge_retrains);
    $display("worst data code offset %0d/%0d codes, %0d retrains", worst_offset_sub, SUB,
             retrains_seen);
    if (ber > 0.0) begin
      $display("bit errors at %g per bit: %0d flips, %0d damaged lanes at limit %0d", ber,
               bit_flips, damaged_lanes, mismatch_limit);
    end
    if (checks == 0) fail("no checks made");
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
