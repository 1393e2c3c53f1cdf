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
  localparam int unsigned VALID_LAG = 8;
  localparam real CENTRE_LIMIT = 2.0;
  localparam int unsigned HIST = CODE_LATENCY + 1;

  // Tracking updates (Physical Layer, Eye Training): the first walk step
  // shows in cycle D + 513, later ones every 4,096 cycles after the start of
  // the last, and idle from cycle 349 of an update on no longer stops it
  localparam int unsigned FIRST_UPDATE = 513;
  localparam int unsigned UPDATE_PERIOD = 4096;
  localparam int unsigned WALKS_DONE = 349;
  localparam int unsigned CATCH_UP_SPACING = 400;

  // Idle intervals of the partner (Low-Power Idle, Refresh Interval): a
  // budget loaded with BUDGET_BASE less 16 per exit block at the first flit
  // after an exit falls by one per cycle, and the entry decision caps the
  // interval at the budget, or at SHORT_IDLE when the budget is lower. The
  // receiver is idle for the interval plus the exit, which is 89 cycles at 5
  // blocks and 16 more for each further block.
  localparam int unsigned STAY = 1_536;
  localparam int unsigned BUDGET_BASE = 7_824;
  localparam int unsigned SHORT_IDLE = 3_072;
  localparam int unsigned EXIT_CYCLES = 89;
  localparam int unsigned EXIT_BLOCKS = 5;
  localparam int unsigned BLOCK_CYCLES = 16;
  localparam int unsigned ENTRY_LEAD = 30;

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
  int unsigned refresh_write;
  int unsigned exit_blocks;
  int unsigned exit_cycles;
  int unsigned idle_periods;
  int unsigned budget_idles;
  int unsigned floor_idles;
  real         worst;
  int          worst_lane;
  longint      worst_cycle;
  real         worst_wake;
  real         worst_traffic;
  real         worst_even;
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

  // The partner's first flit after its last exit, -1 before the first exit
  longint      first_flit;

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

  // Updates on a known timeline, while lane 0 may move: no move is active in
  // cycles -2 to 354 of an update, and every lane leaves its park for the
  // first walk step in cycle 0
  localparam int unsigned UPDATE_BEFORE = 2;
  localparam int unsigned UPDATE_LAST = 354;

  longint      grid_start;
  code_t       mon_before  [NUM_PHY_LANES];
  int unsigned grid_checks;

  function automatic void check_grid();
    longint offset;
    if (grid_start < 0) return;
    offset = (cycle - grid_start + UPDATE_BEFORE) % UPDATE_PERIOD;
    if (offset <= UPDATE_BEFORE + UPDATE_LAST && move_active) begin
      fail($sformatf(
           "move of lane %0d in cycle %0d of an update",
           move_lane,
           int'(offset) - int'(UPDATE_BEFORE)
           ));
    end
    if (offset == UPDATE_BEFORE) begin
      grid_checks++;
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (mon_code[p] == mon_before[p]) fail($sformatf("lane %0d sat out an update", p));
      end
    end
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
        if (lanes[p].width % 2 == 0 && gap > worst_even) worst_even = gap;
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
    check_grid();
    for (int p = 0; p < NUM_PHY_LANES; p++) mon_before[p] = mon_code[p];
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
  // turn, stay: as idle, with even widths on the even lanes and odd widths
  // on the others, and centres on the 1/8192 grid of the drift.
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
      end else if (scenario inside {"turn", "stay"}) begin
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
  // first active cycle, lasts the partner's idle interval plus the exit. RX
  // valid falls a few cycles into idle and returns before its end.
  //
  // The partner's entry decision is taken ENTRY_LEAD cycles before i_pm_idle
  // rises, and its first flit after an exit in the cycle of the catch-up
  // pulse. In the link at full width the receiver enters idle 30 cycles after
  // the decision, and the first flit starts 17 cycles before the pulse.
  // Taking the flit at the pulse leaves the budget 17 cycles fuller at each
  // decision than in the link, so every capped idle period here is at least
  // as long as the rule allows it.

  function automatic int unsigned budget_at(input longint decision);
    longint left;
    if (first_flit < 0) return 0;
    left = longint'(BUDGET_BASE - BLOCK_CYCLES * exit_blocks) - (decision - first_flit);
    return (left > 0) ? int'(left) : 0;
  endfunction

  // Cap of an idle period whose i_pm_idle rises in cycle entry
  function automatic int unsigned idle_cap(input longint entry);
    int unsigned left;
    left = budget_at(entry - ENTRY_LEAD);
    return (left >= SHORT_IDLE) ? left : SHORT_IDLE;
  endfunction

  function automatic bit within_budget(input longint entry);
    return budget_at(entry - ENTRY_LEAD) >= SHORT_IDLE;
  endfunction

  // REFRESH is read as the timer runs, so a write of refresh_write
  // WRITE_DELAY cycles into the idle period moves its end, within the cap
  localparam int unsigned WRITE_DELAY = 2_000;

  function automatic int unsigned idle_interval(input longint entry, input bit rewrite = 1'b0);
    int unsigned cap;
    int unsigned interval;
    cap      = idle_cap(entry);
    interval = (refresh < cap) ? refresh : cap;
    if (rewrite && WRITE_DELAY < interval) begin
      interval = (refresh_write < cap) ? refresh_write : cap;
      if (interval < WRITE_DELAY) interval = WRITE_DELAY;
    end
    return interval;
  endfunction

  // Idle from the next cycle on for the interval of the rule plus the exit,
  // or for cap cycles when an earlier wake ends it first
  task automatic idle_period(input int unsigned cap = 0, input bit rewrite = 1'b0);
    longint      entry;
    longint      decision;
    int unsigned idle;
    entry    = cycle + 1;
    decision = entry - ENTRY_LEAD;
    idle     = idle_interval(entry, rewrite) + exit_cycles;
    if (cap != 0 && cap < idle) idle = cap;
    if (within_budget(entry)) budget_idles++;
    else floor_idles++;
    $display("cycle %0d: idle for %0d cycles, decision %0d cycles after the first flit, budget %0d",
             entry, idle, (first_flit < 0) ? -1 : decision - first_flit, budget_at(decision));
    grid_start = -1;
    @(negedge clk);
    cycle++;
    pm_idle = 1'b1;
    phy_step();
    run_cycles(VALID_LAG);
    quiet = 1;
    if (rewrite) begin
      run_cycles(WRITE_DELAY - VALID_LAG - 1);
      refresh = refresh_write;
      run_cycles(idle - WRITE_DELAY - 40);
    end else begin
      run_cycles(idle - VALID_LAG - 40);
    end
    quiet = 0;
    run_cycles(39);
    @(negedge clk);
    cycle++;
    pm_idle     = 1'b0;
    pm_catch_up = 1'b1;
    pulse_cycle = cycle;
    first_flit  = cycle;
    phy_step();
    @(negedge clk);
    cycle++;
    pm_catch_up = 1'b0;
    phy_step();
    idle_periods++;
  endtask

  // Active stretches from the stay time on with the entry decision inside the
  // budget, or up to 2,500 cycles past it, and idle periods of the rule or
  // cut short by a wake
  task automatic idle_round();
    int unsigned fresh;
    int unsigned last;
    int unsigned full;
    int unsigned idle;
    last = BUDGET_BASE - BLOCK_CYCLES * exit_blocks - SHORT_IDLE;
    if (first_flit >= 0 && $urandom_range(1)) fresh = $urandom_range(last, STAY);
    else fresh = $urandom_range(last + 2_500, last + 1);
    if (first_flit < 0) run_cycles(fresh);
    else while (cycle + 1 < first_flit + fresh + ENTRY_LEAD) run_cycles(1);
    full = idle_interval(cycle + 1) + exit_cycles;
    idle = $urandom_range(3) == 0 ? $urandom_range(full, 1_000) : full - $urandom_range(40);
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
  // until the catch-up step.
  //
  // turn: idle starts at the round's phase of the update period, counted from
  // cycle 0 of an update, on the timeline of the updates seen so far. It
  // comes long after the last exit, so it lasts the short interval.
  // stay: each round first makes an exit, then crosses the level after the
  // high walk of its catch-up update and takes the entry decision F cycles
  // after the first flit of that exit, inside the budget. F is the stay time,
  // BUDGET_FRESH, where the cap cuts the default interval, or late, where
  // idle stops the first update after the catch-up update in its last walk
  // step and so keeps the catch-up edges in effect.
  //
  // Lanes 2k and 2k + 1 have an even and an odd width, the same turn
  // a = 0.1 to 0.9 by k and the round, and both cross upward or both
  // downward, by k / 2 and the round. psi runs over 256 to 332 in steps of 4
  // by the lane and the round.

  localparam int unsigned PLAN_LEAD = 19_000;
  localparam int unsigned WAKE_HOLD = 400;
  localparam int unsigned PSI_FIRST = 256;
  localparam int unsigned PSI_STEPS = 20;
  localparam int unsigned CATCH_UP_START = 3;
  localparam int unsigned STEP_CYCLES = 25;
  localparam int unsigned BUDGET_FRESH = 1_700;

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

  function automatic void plan_round(input int round, input longint now, input longint last_done);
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
    plan_round(round, now, last_done);
    while (cycle + 1 < entry) run_cycles(1);
    if (within_budget(entry)) fail($sformatf("round %0d: idle entry within the budget", round));
    idle_period();
    run_cycles(WAKE_HOLD);
    $display(
        "round %0d: idle in cycle %0d of an update (cycle %0d), worst %.3f codes, lane %0d, %0d cycles after the pulse",
        round, phase, entry, worst_round, worst_round_lane, worst_round_cycle - pulse_cycle);
  endtask

  task automatic stay_round(input int round, input string entry_at, input int unsigned base);
    longint      now;
    longint      exit_entry;
    longint      pulse;
    longint      entry;
    int unsigned exit_idle;
    int unsigned fresh;
    // Undo a write of the last idle period
    refresh    = base;
    now        = cycle;
    exit_entry = now + 1;
    exit_idle  = idle_interval(exit_entry) + exit_cycles;
    if (exit_entry + exit_idle + CATCH_UP_START + PSI_FIRST < now + PLAN_LEAD) begin
      exit_entry = now + PLAN_LEAD - exit_idle - CATCH_UP_START - PSI_FIRST;
      exit_idle  = idle_interval(exit_entry) + exit_cycles;
    end
    pulse = exit_entry + exit_idle;
    $display("round %0d: exit in cycle %0d, catch-up update in cycle %0d", round, pulse,
             pulse + CATCH_UP_START);
    plan_round(round, now, pulse + CATCH_UP_START);
    while (cycle + 1 < exit_entry) run_cycles(1);
    idle_period();
    if (pulse_cycle != pulse) fail($sformatf("round %0d: exit in cycle %0d", round, pulse_cycle));
    while (cycle < pulse + CATCH_UP_START + 2 * STEP_CYCLES) run_cycles(1);
    if (update_start < pulse + CATCH_UP_START - 1 || update_start > pulse + CATCH_UP_START) begin
      fail($sformatf("round %0d: catch-up update in cycle %0d", round, update_start));
    end
    if (entry_at == "late") entry = update_start + UPDATE_PERIOD + WALKS_DONE - 1;
    else if (entry_at == "budget") entry = pulse + BUDGET_FRESH + ENTRY_LEAD;
    else entry = pulse + STAY + ENTRY_LEAD;
    fresh = int'(entry - ENTRY_LEAD - pulse);
    while (cycle + 1 < entry) run_cycles(1);
    if (!within_budget(entry)) fail($sformatf("round %0d: idle entry outside the budget", round));
    idle_period(0, refresh_write != 0);
    run_cycles(WAKE_HOLD);
    $display(
        "round %0d: entry decision %0d cycles after the first flit (idle in cycle %0d), worst %.3f codes, lane %0d, %0d cycles after the pulse",
        round, fresh, entry, worst_round, worst_round_lane, worst_round_cycle - pulse_cycle);
  endtask

  // ==========================================================================
  // Turning drift around a move
  // ==========================================================================
  // Here every lane drifts up after training and stops with its high edge 1 to
  // 3 codes from code 127, except lane 17, which stops at 4 or 5 codes and so
  // moves last. The update after link-up makes every lane due, and the queue
  // runs seven moves per update period, so lane 17 moves in cycle MOVE_LAST
  // (1,888) of the third update. It takes part in that update and in the next,
  // and turns as in a round of the turning drift, with its crossing psi cycles
  // into the update of its move. Idle starts at the given phase of the next
  // update, at least ENTRY_QUIET cycles after own HOLD falls, as the partner's
  // entry time allows.

  localparam int unsigned BATCH = NUM_PHY_LANES;
  localparam int unsigned QUEUE_PER_PERIOD = 7;
  localparam int unsigned MOVE_FIRST = 358;
  localparam int unsigned MOVE_SPACING = 510;
  localparam int unsigned QUEUE_PERIODS = (BATCH - 1) / QUEUE_PER_PERIOD + 1;
  localparam int unsigned MOVE_LAST = MOVE_FIRST + ((BATCH - 1) % QUEUE_PER_PERIOD) * MOVE_SPACING;
  localparam int unsigned LINK_PHASE = 400;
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
    last_update = update_start + UPDATE_PERIOD * QUEUE_PERIODS;
    entry = last_update + UPDATE_PERIOD + phase;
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
    grid_start = update_start;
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
    if (moves != BATCH || last_start != last_update + MOVE_LAST || move_lane != LAST_LANE) begin
      fail($sformatf(
           "%0d moves, the last of lane %0d in cycle %0d, %0d moves and the last in %0d planned",
           moves,
           move_lane,
           last_start,
           BATCH,
           last_update + MOVE_LAST
           ));
    end
    if (hold_low < 0 || hold_low + ENTRY_QUIET > entry) begin
      fail($sformatf("own HOLD low from cycle %0d, idle planned in cycle %0d", hold_low, entry));
    end
    if (grid_checks != QUEUE_PERIODS + 1) begin
      fail($sformatf("%0d updates checked, %0d expected", grid_checks, QUEUE_PERIODS + 1));
    end
    idle_period();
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
    int unsigned rounds;
    int unsigned refresh_base;
    string       phase_set;
    string       entry_at;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "link";
    if (!$value$plusargs("cycles=%d", run_length)) run_length = 100_000;
    if (!$value$plusargs("refresh=%d", refresh)) refresh = 6_144;
    if (!$value$plusargs("refresh_write=%d", refresh_write)) refresh_write = 0;
    if (!$value$plusargs("exit_blocks=%d", exit_blocks)) exit_blocks = EXIT_BLOCKS;
    if (!$value$plusargs("phases=%s", phase_set)) phase_set = "coarse";
    if (!$value$plusargs("entry=%s", entry_at)) entry_at = "stay";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
    exit_cycles    = EXIT_CYCLES + BLOCK_CYCLES * (exit_blocks - EXIT_BLOCKS);
    errors         = 0;
    cycle          = 0;
    quiet          = 0;
    worst          = 0.0;
    worst_lane     = -1;
    worst_cycle    = 0;
    worst_wake     = 0.0;
    worst_traffic  = 0.0;
    worst_even     = 0.0;
    worst_odd      = 0.0;
    measure        = 1'b0;
    done_cycle     = -1;
    walk_cycle     = -1;
    update_start   = -1;
    period_seen    = UPDATE_PERIOD;
    pulse_cycle    = -1;
    first_flit     = -1;
    starts_checked = 0;
    watch_on       = 1'b1;
    grid_start     = -1;
    grid_checks    = 0;
    idle_periods   = 0;
    budget_idles   = 0;
    floor_idles    = 0;
    prbs_mode      = 1'b1;
    rst_n          = 1'b0;
    sweep_start    = 1'b0;
    track_en       = 1'b0;
    rx_good        = '1;
    pm_idle        = 1'b0;
    pm_catch_up    = 1'b0;
    $display("refresh %0d cycles, rewritten to %0d in idle, exit of %0d blocks (%0d cycles)",
             refresh, refresh_write, exit_blocks, exit_cycles);
    refresh_base = refresh;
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
      // Moving lanes show a walk of their own, so lane 0 no longer tells
      // update starts
      watch_on = 1'b0;
      move_round(psi, phase);
    end else if (scenario == "turn") begin
      // Every phase of the period in steps of 32 and the last two cycles, or
      // the last cycles of the walks, where idle stops an update
      if (phase_set == "fine") phases = '{320, 332, 340, 344, 346, 347, 348, 349, 350, 351};
      else for (int unsigned phase = 0; phase < UPDATE_PERIOD; phase += 32) phases.push_back(phase);
      if (phase_set != "fine") phases = {phases, UPDATE_PERIOD - 2, UPDATE_PERIOD - 1};
      foreach (phases[i]) turn_round(i, phases[i]);
    end else if (scenario == "stay") begin
      for (int round = 0; round < rounds; round++) stay_round(round, entry_at, refresh_base);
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
    $display("worst distance %.3f codes on a lane of even width, %.3f on one of odd width",
             worst_even, worst_odd);
    $display("%0d idle periods entered inside the budget, %0d at the floor", budget_idles,
             floor_idles);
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
