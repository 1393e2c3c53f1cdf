// ============================================================================
// tb_hsd_dll_ctl_drift.sv : data code against a continuously drifting eye
// ============================================================================

module tb_hsd_dll_ctl_drift;
  import hsd_pkg::*;
  import hsd_dll_ctl_pkg::limit_t;

  localparam int unsigned DRIFT_CYCLES = 8192;
  localparam real RATE = 1.0 / real'(DRIFT_CYCLES);
  localparam int unsigned TRAIN_BOUND = 60_000;
  localparam int unsigned LINK_DELAY = 7_000;
  localparam int unsigned STAY = 1_536;
  localparam int unsigned VALID_LAG = 8;
  localparam real CENTRE_LIMIT = 2.0;
  localparam int unsigned HIST = CODE_LATENCY + 1;

  // Tracking updates (Physical Layer, Eye Training): the first walk step
  // shows in cycle D + 513, later ones every 512 cycles after the start of
  // the last, and idle from cycle 349 of an update on no longer stops it
  localparam int unsigned FIRST_UPDATE = 513;
  localparam int unsigned UPDATE_PERIOD = 512;
  localparam int unsigned WALKS_DONE = 349;
  localparam int unsigned CATCH_UP_SPACING = 400;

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
      .i_min_width     (code_t'(8)),
      .i_mismatch_limit(limit_t'(0)),
      .i_lane_enable   ('1),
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
      .i_move_room_down('1),
      .i_move_room_up  ('1),
      .i_pm_idle       (pm_idle),
      .i_pm_catch_up   (pm_catch_up),
      .o_move_hold     (move_hold),
      .o_move_urgent   (move_urgent)
  );

  // ==========================================================================
  // PHY model
  // ==========================================================================
  // The eye centre moves continuously at rate codes per cycle, and the drift
  // reverses at each planned turn. A sampler at code k is inside copy n when
  // |k - (centre + 64n)| <= width/2 - 1, and then takes bit (32t + i + n) of
  // the lane's stream as bit i of word t. Outside every copy it returns
  // random bits. Centres and rates are multiples of 1/8192, so every
  // position is exact.

  class lane_model;
    real    base_centre;
    longint base_cycle;
    real    rate;
    longint turns       [   $];
    int     width;
    int     mon_offset;
    code_t  data_hist   [HIST];
    code_t  mon_hist    [HIST];
    lfsr_t  lfsr;
    word_t  stream      [   5];

    function new(input int p);
      lfsr        = lfsr_seed(lane_idx_t'(p));
      base_cycle  = 0;
      base_centre = 0.0;
      rate        = 0.0;
      for (int h = 0; h < HIST; h++) begin
        data_hist[h] = '0;
        mon_hist[h]  = '0;
      end
      for (int s = 0; s < 5; s++) stream[s] = $urandom();
    endfunction

    function automatic real centre(input longint t);
      return base_centre + rate * real'(t - base_cycle);
    endfunction

    function automatic void set_rate(input longint t, input real new_rate);
      base_centre = centre(t);
      base_cycle  = t;
      rate        = new_rate;
    endfunction

    function automatic void turn_at(input longint t);
      turns.push_back(t);
      turns.sort();
    endfunction

    function automatic void apply_turns(input longint t);
      while (turns.size() > 0 && turns[0] <= t) set_rate(turns.pop_front(), -rate);
    endfunction

    function automatic bit in_eye(input int code, input longint t, output int copy);
      real e;
      real d;
      e    = centre(t);
      copy = $rtoi($floor((real'(code) - e) / real'(CODES_PER_UI) + 0.5));
      d    = real'(code) - (e + real'(CODES_PER_UI) * real'(copy));
      if (d < 0.0) d = -d;
      return d <= real'(width) / 2.0 - 1.0;
    endfunction

    function automatic word_t sample_word(input int code, input longint t);
      int          copy;
      logic [95:0] bits;
      if (code < 0 || code >= NUM_CODES) return $urandom();
      if (!in_eye(code, t, copy)) return $urandom();
      if (copy < -1 || copy > 1) return $urandom();
      bits = {stream[4], stream[3], stream[2]};
      return bits[32+copy+:32];
    endfunction

    // Distance of the applied data code to the nearest eye centre
    function automatic real distance(input longint t);
      real d;
      int  copy;
      copy =
          $rtoi($floor((real'(data_hist[CODE_LATENCY]) - centre(t)) / real'(CODES_PER_UI) + 0.5));
      d = real'(data_hist[CODE_LATENCY]) - (centre(t) + real'(CODES_PER_UI) * real'(copy));
      return (d < 0.0) ? -d : d;
    endfunction

    function automatic void step(input code_t data_out, input code_t mon_out, input bit prbs,
                                 input longint t, output word_t data_word,
                                 output word_t mon_out_word);
      apply_turns(t);
      for (int s = 0; s < 4; s++) stream[s] = stream[s+1];
      if (prbs) begin
        stream[4] = lfsr_word(lfsr);
        lfsr      = lfsr_next(lfsr);
      end else begin
        stream[4] = $urandom();
      end
      for (int h = HIST - 1; h > 0; h--) begin
        data_hist[h] = data_hist[h-1];
        mon_hist[h]  = mon_hist[h-1];
      end
      data_hist[0] = data_out;
      mon_hist[0]  = mon_out;
      data_word    = sample_word(int'(data_hist[CODE_LATENCY]), t);
      mon_out_word = sample_word(int'(mon_hist[CODE_LATENCY]) + mon_offset, t);
    endfunction
  endclass

  lane_model   lanes             [NUM_PHY_LANES];
  longint      cycle;
  bit          prbs_mode;
  int unsigned quiet;
  int unsigned errors;
  string       scenario;
  int unsigned run_length;
  int unsigned refresh;
  int unsigned wake_cycles;
  int unsigned idle_periods;
  real         worst;
  int          worst_lane;
  longint      worst_cycle;
  real         worst_wake;
  real         worst_traffic;
  real         worst_odd;
  real         worst_round;
  int          worst_round_lane;
  longint      worst_round_cycle;
  bit          measure;
  longint      done_cycle;
  longint      walk_cycle;

  // Update starts. The walk steps change lane 0's monitor code every 25
  // cycles, so a change 25 cycles before the next one, and not 25 cycles
  // after the one before, is cycle 0 of an update. The park comes 26 cycles
  // after the last step.
  code_t       mon_last;
  longint      mon_change;
  longint      mon_change_before;
  longint      update_start;
  longint      period_seen;
  longint      pulse_cycle;
  int unsigned starts_checked;
  bit          watch_on;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // An update starts one period after the last. After idle the catch-up
  // starts in the cycle after the pulse, so its first walk step shows two
  // cycles later, or one cycle earlier when a regular update was due in the
  // cycle of the pulse and counts as the catch-up. Every idle period here
  // needs one catch-up update.
  function automatic void update_started(input longint start);
    bit ok;
    if (walk_cycle < 0) begin
      walk_cycle   = start;
      update_start = start;
      return;
    end
    if (pulse_cycle > update_start) begin
      ok = (start == pulse_cycle + 3 || start == pulse_cycle + 2);
    end else begin
      ok = (start == update_start + UPDATE_PERIOD);
      // Back-to-back catch-up updates say nothing of the period
      if (start > update_start + CATCH_UP_SPACING) period_seen = start - update_start;
    end
    starts_checked++;
    if (!ok) begin
      fail($sformatf(
           "update started in cycle %0d, last start %0d, last catch-up pulse %0d",
           start,
           update_start,
           pulse_cycle
           ));
    end
    update_start = start;
  endfunction

  function automatic void watch_updates();
    if (!watch_on || mon_code[0] == mon_last) return;
    if (cycle - mon_change == 25 && mon_change - mon_change_before != 25) begin
      update_started(mon_change);
    end
    mon_last          = mon_code[0];
    mon_change_before = mon_change;
    mon_change        = cycle;
  endfunction

  // One cycle of the PHY and of the distance check
  task automatic phy_step();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      word_t d;
      word_t m;
      lanes[p].step(data_code[p], mon_code[p], prbs_mode, cycle, d, m);
      rx_word[p]  = d;
      mon_word[p] = m;
      rx_valid[p] = (quiet == 0);
      if (measure && !pm_idle && lane_pass[p]) begin
        real gap;
        gap = lanes[p].distance(cycle);
        if (gap > worst) begin
          worst       = gap;
          worst_lane  = p;
          worst_cycle = cycle;
        end
        if (lanes[p].width % 2 == 1 && gap > worst_odd) worst_odd = gap;
        if (gap > worst_round) begin
          worst_round       = gap;
          worst_round_lane  = p;
          worst_round_cycle = cycle;
        end
        if (pulse_cycle >= 0 && cycle < pulse_cycle + 1_000) begin
          if (gap > worst_wake) worst_wake = gap;
        end else if (gap > worst_traffic) begin
          worst_traffic = gap;
        end
      end
    end
    if (sweep_done && done_cycle < 0) begin
      done_cycle        = cycle;
      mon_last          = mon_code[0];
      mon_change        = cycle;
      mon_change_before = cycle;
    end
    if (done_cycle >= 0) watch_updates();
    if (retrain_req) fail("retrain request");
    if (move_active && scenario != "move") fail("eye-copy move started");
  endtask

  task automatic run_cycles(input int unsigned n);
    repeat (n) begin
      @(negedge clk);
      cycle++;
      phy_step();
    end
  endtask

  // ==========================================================================
  // Channels
  // ==========================================================================
  // link: every lane drifts up at the limit from reset, width 24, monitor
  // offset 0, lane p centred at 40 + p/18 in cycle 21,000.
  // idle: every lane drifts up or down at the limit, widths 20 to 40,
  // monitor offsets -4 to 4, centres 56 to 72 in cycle 21,000.
  // turn: as idle, with even widths on the even lanes and odd widths on the
  // others, and centres on the 1/8192 grid of the drift.
  // move: width 50, monitor offset 0, still at 95 to 95.27 in training, so
  // that the sweep takes the copy that later drifts toward code 127.

  task automatic setup_lanes();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      lanes[p] = new(p);
      if (scenario == "link") begin
        lanes[p].rate        = RATE;
        lanes[p].width       = 24;
        lanes[p].mon_offset  = 0;
        lanes[p].base_centre = 40.0 + real'(p) / 18.0 - 21000.0 * RATE;
      end else if (scenario == "move") begin
        lanes[p].rate        = 0.0;
        lanes[p].width       = 50;
        lanes[p].mon_offset  = 0;
        lanes[p].base_centre = 95.0 + real'(p) / 64.0;
      end else if (scenario == "turn") begin
        lanes[p].rate        = $urandom_range(1) ? RATE : -RATE;
        lanes[p].width       = 2 * int'($urandom_range(20, 10)) + (p % 2);
        lanes[p].mon_offset  = int'($urandom_range(8)) - 4;
        lanes[p].base_centre = 56.0 + real'($urandom_range(16 * DRIFT_CYCLES)) * RATE;
      end else begin
        lanes[p].rate = $urandom_range(1) ? RATE : -RATE;
        lanes[p].width = $urandom_range(40, 20);
        lanes[p].mon_offset = int'($urandom_range(8)) - 4;
        lanes[p].base_centre = 56.0 + real'($urandom_range(16000)) / 1000.0 -
            lanes[p].rate * 21000.0;
      end
      $display("lane %0d: width %0d, monitor offset %0d, centre %.3f in cycle 21000, rate %.7f", p,
               lanes[p].width, lanes[p].mon_offset, lanes[p].centre(21000), lanes[p].rate);
    end
  endtask

  // ==========================================================================
  // Idle pattern
  // ==========================================================================
  // The receiver's idle, from i_pm_idle high to the catch-up pulse in its
  // first active cycle, lasts the partner's refresh time plus the exit, which
  // is 89 cycles at the default exit length of 5 blocks and 249 at the
  // longest of 15. RX valid falls a few cycles into idle and returns before
  // its end.

  task automatic idle_period(input int unsigned idle);
    @(negedge clk);
    cycle++;
    pm_idle = 1'b1;
    phy_step();
    run_cycles(VALID_LAG);
    quiet = 1;
    run_cycles(idle - VALID_LAG - 40);
    quiet = 0;
    run_cycles(39);
    @(negedge clk);
    cycle++;
    pm_idle     = 1'b0;
    pm_catch_up = 1'b1;
    pulse_cycle = cycle;
    phy_step();
    @(negedge clk);
    cycle++;
    pm_catch_up = 1'b0;
    phy_step();
    idle_periods++;
  endtask

  // Active stretches of at least the stay time, and idle periods up to the
  // refresh bound plus the wake
  task automatic idle_round();
    int unsigned active;
    int unsigned idle;
    active = $urandom_range(STAY + 2_500, STAY + 100);
    idle = $urandom_range(3) == 0 ? $urandom_range(refresh + wake_cycles, 1_000) :
        refresh + wake_cycles - $urandom_range(40);
    run_cycles(active);
    idle_period(idle);
  endtask

  // ==========================================================================
  // Turning drift
  // ==========================================================================
  // Each round makes every lane cross a level of its code grid (whole codes
  // for an even width, half codes for an odd one) psi cycles after the start
  // of the last update that completes before idle, late enough for that
  // update not to see it. The lane comes back to the level from a turn a
  // codes beyond it, after crossing it the other way, so for an even width
  // the data code trails the centre by a whole code and the lean of its step
  // points the wrong way. It goes on in the same direction through idle and
  // until the catch-up step. Idle starts at the round's phase of the update
  // period, counted from cycle 0 of an update, on the timeline of the
  // updates seen so far.
  //
  // Lanes 2k and 2k + 1 have an even and an odd width, the same turn
  // a = 0.1 to 0.9 by k and the round, and both cross upward or both
  // downward, by k / 2 and the round. psi runs over 256 to 332 in steps of 4
  // by the lane and the round.

  localparam int unsigned PLAN_LEAD = 19_000;
  localparam int unsigned WAKE_HOLD = 400;
  localparam int unsigned PSI_FIRST = 256;
  localparam int unsigned PSI_STEPS = 20;

  int unsigned phases[$];

  // Plans the drift of lane p from cycle now so that it crosses a level
  // going dir in cycle crossing, from a turn a codes beyond it. The lane
  // heads dir from now and turns back after hold cycles, which sets where
  // the level lies.
  function automatic void plan_lane(input int p, input longint now, input longint crossing,
                                    input int dir, input real a);
    real    grid;
    real    level;
    real    aim;
    longint hold;
    longint turn;
    grid = (lanes[p].width % 2 == 0) ? 0.0 : 0.5;
    aim  = lanes[p].centre(now) - real'(dir) * RATE * real'(crossing - now);
    if (dir > 0) level = $ceil(aim + 2.0 * a - grid) + grid;
    else level = $floor(aim - 2.0 * a - grid) + grid;
    hold = longint'($rtoi((real'(dir) * (level - aim) - 2.0 * a) / (2.0 * RATE) + 0.5));
    turn = crossing - longint'($rtoi(a / RATE + 0.5));
    if ((lanes[p].rate > 0.0) != (dir > 0)) lanes[p].turn_at(now);
    lanes[p].turn_at(now + hold);
    lanes[p].turn_at(turn);
    $display(
        "cycle %0d: lane %0d (width %0d) turns in cycle %0d %.3f codes %s level %.1f, crosses it in cycle %0d",
        now, p, lanes[p].width, turn, a, (dir > 0) ? "below" : "above", level, crossing);
  endfunction

  task automatic turn_round(input int round, input int unsigned phase);
    longint start;
    longint last_done;
    longint entry;
    longint now;
    now   = cycle;
    start = update_start;
    do begin
      start += period_seen;
      last_done = (phase < WALKS_DONE) ? start - period_seen : start;
    end while (last_done + PSI_FIRST < now + PLAN_LEAD);
    entry = start + phase;
    $display("round %0d: last update before idle in cycle %0d, idle in cycle %0d", round,
             last_done, entry);
    worst_round      = 0.0;
    worst_round_lane = -1;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      int  pair;
      int  dir;
      real a;
      int  psi;
      pair = p / 2;
      dir  = ((pair / 2 + round) % 2 == 0) ? 1 : -1;
      a    = 0.1 * real'(1 + (pair + round) % 9);
      psi  = PSI_FIRST + 4 * ((p + 7 * round) % PSI_STEPS);
      plan_lane(p, now, last_done + psi, dir, a);
    end
    while (cycle + 1 < entry) run_cycles(1);
    idle_period(refresh + wake_cycles);
    run_cycles(WAKE_HOLD);
    $display(
        "round %0d: idle in cycle %0d of an update (cycle %0d), worst %.3f codes, lane %0d, %0d cycles after the pulse",
        round, phase, entry, worst_round, worst_round_lane, worst_round_cycle - pulse_cycle);
  endtask

  // ==========================================================================
  // Turning drift around a move
  // ==========================================================================
  // A lane that moves sits out the update that starts during its move, so
  // its data code follows the results of the update before the move until
  // its next update. Here every lane drifts up after training and stops
  // with its high edge 1 to 3 codes from code 127, except lane 17, which
  // stops at 4 or 5 codes and so moves last, in the 18th update after
  // link-up. Lane 17 then turns as in a round of the turning drift, with
  // its crossing psi cycles into that update, and idle starts at the given
  // phase of the second update after it, at least ENTRY_QUIET cycles after
  // own HOLD falls, as the partner's entry time allows.

  localparam int unsigned BATCH = NUM_PHY_LANES;
  localparam int unsigned LINK_PHASE = 400;
  localparam int unsigned MOVE_START = 358;
  localparam int unsigned ENTRY_QUIET = 256;
  localparam int LAST_LANE = NUM_PHY_LANES - 1;
  localparam real LAST_LEVEL = 99.0;
  localparam int unsigned LAST_HOLD = 1_000;

  task automatic move_round(input int unsigned psi, input int unsigned phase);
    longint      last_update;
    longint      entry;
    longint      last_start;
    longint      hold_low;
    real         aim;
    real         a;
    int unsigned moves;
    bit          was_active;
    last_update = update_start + UPDATE_PERIOD * BATCH;
    entry = last_update + 2 * UPDATE_PERIOD + phase;
    lanes[LAST_LANE].set_rate(cycle, RATE);
    aim = lanes[LAST_LANE].centre(cycle) - RATE * real'(last_update + psi - cycle);
    a   = (LAST_LEVEL - aim) / 2.0 - RATE * real'(LAST_HOLD);
    lanes[LAST_LANE].turn_at(cycle + LAST_HOLD);
    lanes[LAST_LANE].turn_at(last_update + psi - longint'($rtoi(a / RATE + 0.5)));
    $display("cycle %0d: lane %0d turns %.3f codes below %.1f, crosses it in cycle %0d", cycle,
             LAST_LANE, a, LAST_LEVEL, last_update + psi);
    if (a < 0.1 || a > 0.9) fail($sformatf("lane %0d cannot turn %.3f codes below", LAST_LANE, a));
    moves      = 0;
    last_start = -1;
    hold_low   = -1;
    was_active = 1'b0;
    while (cycle + 1 < entry) begin
      run_cycles(1);
      if (move_active && !was_active) begin
        moves++;
        last_start = cycle;
        $display("cycle %0d: move of lane %0d", cycle, move_lane);
      end
      was_active = move_active;
      if (move_hold) hold_low = -1;
      else if (hold_low < 0) hold_low = cycle;
    end
    if (moves != BATCH || last_start != last_update + MOVE_START) begin
      fail($sformatf(
           "%0d moves, the last in cycle %0d, %0d moves and the last in %0d planned",
           moves,
           last_start,
           BATCH,
           last_update + MOVE_START
           ));
    end
    if (hold_low < 0 || hold_low + ENTRY_QUIET > entry) begin
      fail($sformatf("own HOLD low from cycle %0d, idle planned in cycle %0d", hold_low, entry));
    end
    idle_period(refresh + wake_cycles);
    run_cycles(WAKE_HOLD);
  endtask

  // Drift up to the planned edges, then link-up in cycle LINK_PHASE of an
  // update, so that the next update makes every lane due
  task automatic move_setup(output longint link_at);
    real target [NUM_PHY_LANES];
    bit  moving;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      target[p] = (p == LAST_LANE) ? LAST_LEVEL + 0.3 : 100.25 + real'(p % 3);
      lanes[p].set_rate(cycle, RATE);
    end
    do begin
      run_cycles(1);
      moving = 1'b0;
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (lanes[p].rate > 0.0 && lanes[p].centre(cycle) >= target[p]) begin
          lanes[p].set_rate(cycle, 0.0);
        end
        if (lanes[p].rate > 0.0) moving = 1'b1;
      end
    end while (moving);
    link_at = update_start;
    while (link_at < cycle + 2) link_at += UPDATE_PERIOD;
    link_at += LINK_PHASE - UPDATE_PERIOD;
    if (link_at < cycle + 2) link_at += UPDATE_PERIOD;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned waited;
    int unsigned link_cycle;
    string       phase_set;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "link";
    if (!$value$plusargs("cycles=%d", run_length)) run_length = 100_000;
    if (!$value$plusargs("refresh=%d", refresh)) refresh = 6_144;
    if (!$value$plusargs("wake=%d", wake_cycles)) wake_cycles = 200;
    if (!$value$plusargs("phases=%s", phase_set)) phase_set = "coarse";
    errors         = 0;
    cycle          = 0;
    quiet          = 0;
    worst          = 0.0;
    worst_lane     = -1;
    worst_cycle    = 0;
    worst_wake     = 0.0;
    worst_traffic  = 0.0;
    worst_odd      = 0.0;
    measure        = 1'b0;
    done_cycle     = -1;
    walk_cycle     = -1;
    update_start   = -1;
    period_seen    = UPDATE_PERIOD;
    pulse_cycle    = -1;
    starts_checked = 0;
    watch_on       = 1'b1;
    idle_periods   = 0;
    prbs_mode      = 1'b1;
    rst_n          = 1'b0;
    sweep_start    = 1'b0;
    track_en       = 1'b0;
    rx_good        = '1;
    pm_idle        = 1'b0;
    pm_catch_up    = 1'b0;
    setup_lanes();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      rx_word[p]  = '0;
      mon_word[p] = '0;
      rx_valid[p] = 1'b1;
    end
    run_cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    run_cycles(20);

    // Training
    @(negedge clk);
    cycle++;
    sweep_start = 1'b1;
    phy_step();
    @(negedge clk);
    cycle++;
    sweep_start = 1'b0;
    phy_step();
    waited = 0;
    while (!sweep_done && waited < TRAIN_BOUND) begin
      run_cycles(1);
      waited++;
    end
    if (!sweep_done) fail("training did not finish");
    if (lane_pass != '1) fail($sformatf("lanes passed %05h", lane_pass));
    $display("cycle %0d: training done", cycle);

    // Link-up, then traffic with or without idle
    if (scenario == "move") begin
      longint link_at;
      move_setup(link_at);
      while (cycle + 1 < link_at) run_cycles(1);
    end else begin
      run_cycles(LINK_DELAY + $urandom_range(2_000));
    end
    prbs_mode = 1'b0;
    @(negedge clk);
    cycle++;
    track_en = 1'b1;
    measure = 1'b1;
    link_cycle = int'(cycle);
    phy_step();
    $display("cycle %0d: link up", cycle);
    if (scenario == "idle") begin
      while (cycle < link_cycle + run_length) idle_round();
    end else if (scenario == "move") begin
      int unsigned psi;
      int unsigned phase;
      if (!$value$plusargs("psi=%d", psi)) psi = 280;
      if (!$value$plusargs("phase=%d", phase)) phase = WALKS_DONE - 1;
      // Moving lanes sit out updates, which lane 0 then does not show
      watch_on = 1'b0;
      move_round(psi, phase);
    end else if (scenario == "turn") begin
      // Every phase of the period in steps of 32 and the last two cycles, or
      // the last cycles of the walks, where idle stops an update
      if (phase_set == "fine") phases = '{320, 332, 340, 344, 346, 347, 348, 349, 350, 351};
      else for (int unsigned phase = 0; phase < UPDATE_PERIOD; phase += 32) phases.push_back(phase);
      if (phase_set != "fine") phases = {phases, 510, 511};
      foreach (phases[i]) turn_round(i, phases[i]);
    end else begin
      run_cycles(run_length);
    end

    if (walk_cycle != done_cycle + FIRST_UPDATE) begin
      fail($sformatf(
           "first update walk in cycle %0d, training done in cycle %0d", walk_cycle, done_cycle));
    end
    $display("worst distance %.3f codes, lane %0d, cycle %0d, over %0d idle periods", worst,
             worst_lane, worst_cycle, idle_periods);
    $display("worst distance %.3f codes within 1,000 cycles of a catch-up pulse, %.3f elsewhere",
             worst_wake, worst_traffic);
    $display("worst distance %.3f codes on a lane of odd width", worst_odd);
    $display("%0d update starts checked", starts_checked);
    if (starts_checked == 0) fail("no update start checked");
    if (worst >= CENTRE_LIMIT) begin
      fail($sformatf("data code of lane %0d was %.3f codes from the eye centre", worst_lane, worst
           ));
    end
    if (errors == 0) $display("TEST PASSED (worst %.3f)", worst);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
