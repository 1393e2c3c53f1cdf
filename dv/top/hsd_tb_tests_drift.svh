// ============================================================================
// hsd_tb_tests_drift.svh : data code against the continuous eye centre
// ============================================================================

// --------------------------------------------------------------------------
// Distance meter
// --------------------------------------------------------------------------
// A lane of a direction is measured in every cycle in which it carries flits
// or the exit blocks ahead of them: the receiving die shows o_link_up and
// the lane's word arrives with i_phy_rx_valid high. The channel holds
// i_phy_rx_valid low while the partner's driver is off or waking
// (o_phy_tx_elec_idle) and while the receiver's samplers are off or waking
// (o_phy_rx_low_power), so a direction in low-power idle is not measured.
// The code is the data code in effect after CODE_LATENCY, and the centre is
// that of the eye copy which the code samples, so a lane is measured on
// both sides of an eye-copy move.
localparam real DRIFT_DISTANCE_LIMIT = 2.0;

bit drift_meter_on;
bit drift_meter_skip[2][NUM_PHY_LANES];
real drift_worst[2];
int drift_worst_lane[2];
int drift_worst_code[2];
real drift_worst_eye[2];
longint drift_worst_cycle[2];
longint drift_lane_cycles[2];
longint drift_over[2];

// Runs of cycles at the limit per lane, the first few printed when they end
localparam int DRIFT_RUNS_SHOWN = 10;

longint drift_run_start[2][NUM_PHY_LANES];
longint drift_run_last[2][NUM_PHY_LANES];
real drift_run_peak[2][NUM_PHY_LANES];
longint drift_run_cycle[2][NUM_PHY_LANES];
int drift_run_code[2][NUM_PHY_LANES];
int drift_runs[2];

// With +DRIFT_TRACE=l every change of lane l's applied code is printed
int drift_trace_lane = -1;
int drift_trace_code[2];

function automatic void drift_run_end(input int dir, input int l);
  if (drift_run_start[dir][l] < 0) return;
  if (drift_runs[dir] < DRIFT_RUNS_SHOWN) begin
    $display(
        "[%0d] drift: %s lane %0d on die %0d at the limit in cycles %0d to %0d, peak %0.2f codes in cycle %0d with code %0d",
        g_cycle, u_channel.dir_name(dir), l, link_rx_die(dir), drift_run_start[dir][l],
        drift_run_last[dir][l], drift_run_peak[dir][l], drift_run_cycle[dir][l],
        drift_run_code[dir][l]);
  end
  drift_runs[dir]++;
  drift_run_start[dir][l] = -1;
endfunction

task automatic drift_meter_step();
  for (int dir = 0; dir < 2; dir++) begin
    int rx;
    rx = link_rx_die(dir);
    if (!env.st[rx].link_up) begin
      for (int l = 0; l < NUM_PHY_LANES; l++) drift_run_end(dir, l);
      continue;
    end
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      int  code;
      real offset;
      real distance;
      if (drift_meter_skip[rx][l] || u_channel.rx_valid_r[dir][l] !== 1'b1) begin
        drift_run_end(dir, l);
        continue;
      end
      drift_lane_cycles[dir]++;
      code   = u_channel.applied_code(dir, l);
      offset = u_channel.centre_offset(dir, l, code);
      if (l == drift_trace_lane && code != drift_trace_code[dir]) begin
        $display("[%0d] drift trace %s lane %0d: code %0d, centre %0.2f, monitor code %0d",
                 g_cycle, u_channel.dir_name(dir), l, code, real'(code) - offset,
                 u_channel.mon_code_of(dir, l));
        drift_trace_code[dir] = code;
      end
      distance = (offset < 0.0) ? -offset : offset;
      if (distance >= DRIFT_DISTANCE_LIMIT) begin
        drift_over[dir]++;
        if (drift_run_start[dir][l] < 0) begin
          drift_run_start[dir][l] = g_cycle;
          drift_run_peak[dir][l]  = 0.0;
        end
        drift_run_last[dir][l] = g_cycle;
        if (distance > drift_run_peak[dir][l]) begin
          drift_run_peak[dir][l]  = distance;
          drift_run_cycle[dir][l] = g_cycle;
          drift_run_code[dir][l]  = code;
        end
      end else begin
        drift_run_end(dir, l);
      end
      if (distance > drift_worst[dir]) begin
        drift_worst[dir]       = distance;
        drift_worst_lane[dir]  = l;
        drift_worst_code[dir]  = code;
        drift_worst_eye[dir]   = real'(code) - offset;
        drift_worst_cycle[dir] = g_cycle;
      end
    end
  end
endtask

// Lanes that a test kills or leaves untrained are skipped with
// drift_meter_skip before the meter starts.
task automatic drift_meter_start();
  for (int dir = 0; dir < 2; dir++) begin
    drift_worst[dir]       = -1.0;
    drift_worst_lane[dir]  = -1;
    drift_worst_code[dir]  = 0;
    drift_worst_eye[dir]   = 0.0;
    drift_worst_cycle[dir] = -1;
    drift_lane_cycles[dir] = 0;
    drift_over[dir]        = 0;
    drift_runs[dir]        = 0;
    for (int l = 0; l < NUM_PHY_LANES; l++) drift_run_start[dir][l] = -1;
  end
  if (!$value$plusargs("DRIFT_TRACE=%d", drift_trace_lane)) drift_trace_lane = -1;
  drift_trace_code = '{-1, -1};
  drift_meter_on   = 1'b1;
  fork
    while (drift_meter_on) begin
      @(negedge clk);
      if (drift_meter_on) drift_meter_step();
    end
  join_none
endtask

// Stops the meter, prints the worst distance of each direction and fails
// the test when it reaches the limit
function automatic void drift_meter_check(input string label);
  drift_meter_on = 1'b0;
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) drift_run_end(dir, l);
    $display(
        "RESULT %s %s: worst distance %0.2f codes (limit %0.2f), die %0d lane %0d cycle %0d, code %0d, centre %0.2f, %0d of %0d lane cycles at the limit in %0d runs",
        label, u_channel.dir_name(dir), drift_worst[dir], DRIFT_DISTANCE_LIMIT, link_rx_die(dir),
        drift_worst_lane[dir], drift_worst_cycle[dir], drift_worst_code[dir], drift_worst_eye[dir],
        drift_over[dir], drift_lane_cycles[dir], drift_runs[dir]);
    tb_check(drift_lane_cycles[dir] > 0, $sformatf(
             "%s: no lane cycle with flits measured", u_channel.dir_name(dir)));
    tb_check(drift_worst[dir] < DRIFT_DISTANCE_LIMIT, $sformatf(
             "%s: data code %0d of lane %0d on die %0d is %0.2f codes from the eye centre %0.2f in cycle %0d",
             u_channel.dir_name(
                 dir
             ),
             drift_worst_code[dir],
             drift_worst_lane[dir],
             link_rx_die(
                 dir
             ),
             drift_worst[dir],
             drift_worst_eye[dir],
             drift_worst_cycle[dir]
             ));
  end
endfunction

// ============================================================================
// Drift from reset, before the first tracking update
// ============================================================================
// Every lane of direction A to B drifts up at the specified limit from the
// start, with lane p centred at 40 + p / 18 codes in cycle 21,000, so that the
// fractions of a code at calibration are spread over the lanes. The eyes are
// 24 codes wide and the monitors have no offset. Saturated traffic keeps the
// direction awake from link-up on.
localparam int DRIFT_UP_WIDTH = 24;
localparam real DRIFT_UP_CENTRE = 40.0;
localparam int DRIFT_UP_CYCLE = 21_000;

task automatic test_drift_link_up();
  int            cycles;
  longint        start;
  logic   [31:0] data;
  cycles = link_plusarg("DRIFT_CYCLES", 40_000);
  saturate();
  cfg.max_len = 63;
  wait_configured();
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    real centre;
    centre = DRIFT_UP_CENTRE + real'(l) / real'(NUM_PHY_LANES) -
        real'(DRIFT_UP_CYCLE - g_cycle) / real'(LINK_DRIFT_PERIOD);
    u_channel.set_mon_offset(0, l, 0);
    u_channel.set_eye_fine(0, l, centre, DRIFT_UP_WIDTH);
    u_channel.set_drift(0, l, LINK_DRIFT_PERIOD, 1);
  end
  drift_meter_start();
  wait_link_up();
  env.watch_stall = 1'b1;
  tb_note($sformatf("link up in cycle %0d", g_cycle));
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      read_reg(d, LINK_REG_LANE_STATUS0 + 16'(8 * l), data);
      tb_check(data[1], $sformatf("die %0d: lane %0d failed eye training", d, l));
    end
  end

  start = g_cycle;
  fork
    saturate_traffic();
    begin
      while (g_cycle - start < cycles) @(posedge clk);
      gen_stop = 1'b1;
    end
  join
  drift_meter_check("drift_link_up");
  u_channel.set_drift_all(0, 0);
  gen_stop = 1'b0;
  idle_drain();
  drift_link_checks("drift_link_up");
endtask

// ============================================================================
// Drift across low-power idle
// ============================================================================
// Every lane of both directions drifts up or down at the specified limit from
// the start, with eyes 20 to 40 codes wide and monitor offsets of -4 to 4.
// Idle stays at its register defaults, and each die sends about one message,
// one stream beat and one AXI request per 5,000 cycles, so that the
// directions spend most of the run in idle and wake for the traffic and for
// their refresh timers.
localparam int DRIFT_IDLE_WIDTH_MIN = 20;
localparam int DRIFT_IDLE_WIDTH_MAX = 40;
localparam int DRIFT_IDLE_OFFSET = 4;
localparam int DRIFT_IDLE_GAP_MIN = 4_000;
localparam int DRIFT_IDLE_GAP_MAX = 6_000;

task automatic drift_sparse_traffic(input int d);
  while (!gen_stop) begin
    wait_cycles($urandom_range(DRIFT_IDLE_GAP_MAX, DRIFT_IDLE_GAP_MIN));
    if (gen_stop) break;
    idle_push_one(d, 0);
    idle_push_one(d, 1);
    idle_push_one(d, 3);
  end
endtask

task automatic test_drift_idle();
  int            cycles;
  longint        start;
  logic   [31:0] data;
  cycles = link_plusarg("DRIFT_CYCLES", 150_000);
  cfg.st_max_beats = 1;
  wait_configured();
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      u_channel.eye_width[dir][l] = $urandom_range(DRIFT_IDLE_WIDTH_MAX, DRIFT_IDLE_WIDTH_MIN);
      u_channel.set_mon_offset(dir, l, $urandom_range(2 * DRIFT_IDLE_OFFSET) - DRIFT_IDLE_OFFSET);
    end
    u_channel.set_drift_all(dir, LINK_DRIFT_PERIOD);
  end
  drift_meter_start();
  wait_link_up();
  env.watch_stall = 1'b1;
  tb_note($sformatf("link up in cycle %0d", g_cycle));
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      read_reg(d, LINK_REG_LANE_STATUS0 + 16'(8 * l), data);
      tb_check(data[1], $sformatf("die %0d: lane %0d failed eye training", d, l));
    end
  end

  start = g_cycle;
  fork
    drift_sparse_traffic(0);
    drift_sparse_traffic(1);
    begin
      while (g_cycle - start < cycles) @(posedge clk);
      gen_stop = 1'b1;
    end
  join
  drift_meter_check("drift_idle");
  for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, 0);
  gen_stop = 1'b0;
  idle_drain();
  drift_link_checks("drift_idle");
endtask

// ============================================================================
// Drift that turns before an idle period
// ============================================================================
// Every lane of both directions drifts up or down at the specified limit from
// reset, with eyes 20 to 40 codes wide and monitor offsets of -4 to 4 as in the
// drift across idle above, and the registers stay at their defaults. One lane
// of direction A to B (+TURN_LANE, lane 0 by default) has an eye 30 codes wide,
// a monitor offset of -2 and a centre that drifts down through 86.45 codes in
// cycle 32,090. Each die sends one message, one single-beat stream frame and
// one single-beat AXI access per 20 cycles or so from link-up on. The lane's
// drift turns up in the cycle in which a tracking update of die B first steps
// its data code down after link-up, and the traffic stops 3,800 cycles after
// the start of the next update. The first idle period after link-up then
// begins in the walks of the update after that and stops it, and the refresh
// wakes the direction after the short refresh interval of such a period. The
// run ends 1,000 cycles after that wake, past the catch-up update.
localparam int TURN_WIDTH = 30;
localparam int TURN_OFFSET = -2;
localparam real TURN_CENTRE = 86.45;
localparam int TURN_CENTRE_CYCLE = 32_090;
localparam int TURN_STOP_AFTER = 3_800;
localparam int TURN_GAP_MIN = 10;
localparam int TURN_GAP_MAX = 30;
localparam int TURN_AFTER_WAKE = 1_000;
localparam int TURN_LIMIT = 40_000;

// An idle period stops an update when the receiver's samplers go off by this
// cycle of the update, a few cycles before its walks end
localparam int TURN_SLEEP_LATEST = 340;

// Refresh intervals at the default timers (Low-Power Idle, Refresh
// Interval). The first idle period after link-up gets the floor of the cap.
// An entry at the end of the stay after an exit of E blocks finds the budget
// at 7,824 - 16 E - 1,536 cycles, and gets the smaller of it and
// PM_TIMERS.REFRESH. Die B's samplers stay off from its entry to its wake, a
// little longer than the partner's interval.
localparam int TURN_REFRESH_SHORT = 3_072;
localparam int TURN_REFRESH = 6_144;
localparam int TURN_BUDGET = 7_824;
localparam int TURN_BUDGET_BLOCK = 16;
localparam int TURN_STAY = 1_536;
localparam int TURN_EXIT_DEFAULT = 5;
localparam int TURN_SLEEP_SLACK = 100;

function automatic int turn_long_interval(input int blocks);
  int budget;
  budget = TURN_BUDGET - TURN_BUDGET_BLOCK * blocks - TURN_STAY;
  return (budget < TURN_REFRESH) ? budget : TURN_REFRESH;
endfunction

// Die B's samplers were off for about the interval given
function automatic void turn_check_interval(input longint cycles, input int interval,
                                            input string what);
  tb_check(cycles >= interval && cycles <= interval + TURN_SLEEP_SLACK, $sformatf(
           "die 1's samplers off for %0d cycles in %s, expected a refresh interval of %0d",
           cycles,
           what,
           interval
           ));
endfunction

int turn_lane;

task automatic turn_traffic(input int d, input int kind);
  while (!gen_stop) begin
    wait_cycles($urandom_range(TURN_GAP_MAX, TURN_GAP_MIN));
    if (gen_stop) break;
    idle_push_one(d, kind);
  end
endtask

task automatic turn_traffic_start();
  fork
    turn_traffic(0, 0);
    turn_traffic(0, 1);
    turn_traffic(0, 3);
    turn_traffic(1, 0);
    turn_traffic(1, 1);
    turn_traffic(1, 3);
  join_none
endtask

// Eyes, offsets and drift of both directions as in the drift across idle
function automatic void turn_random_channel();
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      u_channel.eye_width[dir][l] = $urandom_range(DRIFT_IDLE_WIDTH_MAX, DRIFT_IDLE_WIDTH_MIN);
      u_channel.set_mon_offset(dir, l, $urandom_range(2 * DRIFT_IDLE_OFFSET) - DRIFT_IDLE_OFFSET);
    end
    u_channel.set_drift_all(dir, LINK_DRIFT_PERIOD);
  end
endfunction

// Die B's samplers of lane 0 go off and on again
task automatic turn_wait_sleep(input longint limit, output longint sleep_cycle,
                               output longint wake_cycle);
  longint start;
  start       = g_cycle;
  sleep_cycle = -1;
  wake_cycle  = -1;
  while (wake_cycle < 0 && g_cycle - start < limit) begin
    @(negedge clk);
    if (sleep_cycle < 0 && b_phy_rx_low_power[0] === 1'b1) sleep_cycle = g_cycle;
    if (sleep_cycle >= 0 && b_phy_rx_low_power[0] === 1'b0) wake_cycle = g_cycle;
  end
  tb_check(wake_cycle >= 0, $sformatf(
           "die 1's samplers did not go off and on again in %0d cycles", limit));
endtask

// The idle period that began in sleep_cycle stopped the update due one
// period after the update of cycle last, and was a short one
function automatic void turn_check_stop(input longint last, input longint sleep_cycle,
                                        input longint wake_cycle, input string label);
  longint due;
  due = last + TRACK_PERIOD;
  tb_note($sformatf(
          "%s: die 1's samplers off in cycle %0d, cycle %0d of the update due in cycle %0d, for %0d cycles",
          label,
          sleep_cycle,
          sleep_cycle - due,
          due,
          wake_cycle - sleep_cycle
          ));
  tb_check(sleep_cycle >= due && sleep_cycle - due <= TURN_SLEEP_LATEST, $sformatf(
           "%s: idle began in cycle %0d of the update due in cycle %0d, outside its walks",
           label,
           sleep_cycle - due,
           due
           ));
  turn_check_interval(wake_cycle - sleep_cycle, TURN_REFRESH_SHORT, "the first idle period");
endfunction

task automatic turn_check_training();
  logic [31:0] data;
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      read_reg(d, LINK_REG_LANE_STATUS0 + 16'(8 * l), data);
      tb_check(data[1], $sformatf("die %0d: lane %0d failed eye training", d, l));
    end
  end
endtask

task automatic turn_finish(input string label);
  track_stop();
  drift_meter_check(label);
  for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, 0);
  gen_stop = 1'b0;
  turn_check_training();
  drift_link_checks(label);
endtask

// Cases of the drift test, chosen by +DRIFT_CASE
task automatic test_drift_turn();
  string drift_case;
  if (!$value$plusargs("DRIFT_CASE=%s", drift_case)) drift_case = "data_step";
  case (drift_case)
    "data_step":    drift_turn_data_step();
    "first":        drift_turn_first();
    "stay":         drift_turn_stay();
    "moves":        drift_moves();
    "track_period": drift_track_period();
    default:        $fatal(1, "unknown +DRIFT_CASE=%s", drift_case);
  endcase
endtask

task automatic drift_turn_data_step();
  real          centre;
  longint       link_cycle;
  longint       turn_cycle;
  longint       step_update;
  longint       next_update;
  longint       stop_cycle;
  longint       sleep_cycle;
  longint       wake_cycle;
  longint       start;
  logic   [6:0] code;
  turn_lane = link_plusarg("TURN_LANE", 0);
  cfg.st_max_beats = 1;
  wait_configured();
  turn_random_channel();
  centre = TURN_CENTRE + real'(TURN_CENTRE_CYCLE - g_cycle) / real'(LINK_DRIFT_PERIOD);
  u_channel.set_eye_fine(0, turn_lane, centre, TURN_WIDTH);
  u_channel.set_mon_offset(0, turn_lane, TURN_OFFSET);
  u_channel.set_drift(0, turn_lane, LINK_DRIFT_PERIOD, -1);

  track_start(1'b0);
  drift_meter_start();
  wait_link_up();
  env.watch_stall = 1'b1;
  link_cycle = g_cycle;
  tb_note($sformatf("link up in cycle %0d", link_cycle));
  track_read_lanes();
  turn_traffic_start();

  // Turn at the first step down of the data code
  start      = g_cycle;
  code       = b_phy_data_code[turn_lane];
  turn_cycle = -1;
  while (turn_cycle < 0 && g_cycle - start < TURN_LIMIT) begin
    @(negedge clk);
    if (b_phy_data_code[turn_lane] < code) begin
      turn_cycle  = g_cycle;
      step_update = track_last(1);
      u_channel.add_drift_turn(0, turn_lane, turn_cycle);
    end
    code = b_phy_data_code[turn_lane];
  end
  tb_check(turn_cycle >= 0, $sformatf(
           "no step down of lane %0d's data code in %0d cycles", turn_lane, TURN_LIMIT));
  tb_note($sformatf(
          "lane %0d: the update of cycle %0d steps the data code to %0d, centre %0.2f, and the drift turns up",
          turn_lane,
          step_update,
          code,
          real'(code) - u_channel.centre_offset(
              0, turn_lane, int'(code)
          )
          ));

  // Traffic stops a set time into the next update
  track_wait_start(1, turn_cycle, 2 * TRACK_PERIOD, next_update);
  tb_check(next_update - step_update == TRACK_PERIOD, $sformatf(
           "die 1's update after the one of cycle %0d starts in cycle %0d, expected %0d",
           step_update,
           next_update,
           step_update + TRACK_PERIOD
           ));
  stop_cycle = next_update + TURN_STOP_AFTER;
  tb_note($sformatf(
          "next update starts in cycle %0d, traffic stops in cycle %0d", next_update, stop_cycle));
  while (g_cycle < stop_cycle) @(negedge clk);
  gen_stop = 1'b1;

  // Die B's samplers sleep and wake for the refresh
  turn_wait_sleep(TURN_LIMIT, sleep_cycle, wake_cycle);
  turn_check_stop(next_update, sleep_cycle, wake_cycle, "drift_turn");
  void'(track_check_period(1, link_cycle, sleep_cycle, "drift_turn"));
  wait_cycles(TURN_AFTER_WAKE);
  turn_finish("drift_turn");
endtask

// ============================================================================
// Drift that turns at the worst phase around idle
// ============================================================================
// Every lane of direction A to B has an eye of even width from 20 to 40 codes
// and a monitor offset of -4 to 4. Its centre lies between codes 40 and 88,
// with lane p a further p / 18 of a code up, and it drifts at the specified
// limit, in one direction for all lanes, from reset. The fractions of a code
// at any update are thus spread over the lanes. Direction B to A is set as in
// the drift across idle, with centres between codes 40 and 88 as well, so
// that no lane of either direction falls due for a move. The drift of every lane of direction A to B turns
// in cycle 352 of an update of die B, just after its high walk, so that the
// data code leans against the new drift, and the eye edges of that update
// then have to carry the code across an idle period.
localparam int SPREAD_WIDTH_MIN = 10;
localparam int SPREAD_WIDTH_MAX = 20;
localparam int SPREAD_CENTRE_MIN = 40;
localparam int SPREAD_CENTRE_MAX = 88;

// The first idle period: traffic from link-up, the turn after the high walk
// of die B's second update after link-up, and the traffic stopped this many
// cycles before the next update is due, so that the idle period begins in
// its walks, about 250 cycles into it, and stops it
localparam int FIRST_UPDATES = 2;
localparam int FIRST_STOP_BEFORE = 150;

// Idle periods after a stay: traffic for a while after link-up and none
// after it. Every idle period after the first then follows a refresh wake
// at the end of the stay and gets the long interval that the budget of the
// exit leaves. The drift turns after the high walk of the catch-up update
// before each of four such periods. +TURN_EXIT_BLOCKS sets the exit blocks
// that die B asks for.
localparam int STAY_TRAFFIC = 5_000;
localparam int STAY_ROUNDS = 4;
localparam logic [15:0] DRIFT_REG_PM_CTRL = 16'h01E0;
localparam logic [31:0] DRIFT_PM_ENABLE = 32'h0000_0001;

function automatic void turn_spread_channel();
  int direction;
  direction = ($urandom_range(1) != 0) ? 1 : -1;
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    real centre;
    centre = real'($urandom_range(SPREAD_CENTRE_MAX, SPREAD_CENTRE_MIN)) +
        real'(l) / real'(NUM_PHY_LANES);
    u_channel.set_eye_fine(0, l, centre, 2 * $urandom_range(SPREAD_WIDTH_MAX, SPREAD_WIDTH_MIN));
    u_channel.set_mon_offset(0, l, $urandom_range(2 * DRIFT_IDLE_OFFSET) - DRIFT_IDLE_OFFSET);
    u_channel.set_drift(0, l, LINK_DRIFT_PERIOD, direction);
    u_channel.set_eye(1, l, $urandom_range(SPREAD_CENTRE_MAX, SPREAD_CENTRE_MIN),
                      u_channel.eye_width[1][l]);
  end
endfunction

function automatic void turn_all_lanes(input longint cycle);
  for (int l = 0; l < NUM_PHY_LANES; l++) u_channel.add_drift_turn(0, l, cycle);
endfunction

task automatic drift_turn_first();
  longint link_cycle;
  longint turn_update;
  longint next_update;
  longint stop_cycle;
  longint sleep_cycle;
  longint wake_cycle;
  cfg.st_max_beats = 1;
  wait_configured();
  turn_random_channel();
  turn_spread_channel();

  track_start(1'b0);
  drift_meter_start();
  wait_link_up();
  env.watch_stall = 1'b1;
  link_cycle = g_cycle;
  tb_note($sformatf("link up in cycle %0d", link_cycle));
  track_read_lanes();
  turn_traffic_start();

  // Turn after the high walk of die B's second update in traffic
  turn_update = link_cycle;
  for (int n = 0; n < FIRST_UPDATES; n++) begin
    track_wait_start(1, turn_update, 2 * TRACK_PERIOD, turn_update);
  end
  turn_all_lanes(turn_update + TRACK_STEP);
  tb_note($sformatf(
          "drift of direction A to B turns in cycle %0d of die 1's update of cycle %0d",
          TRACK_STEP,
          turn_update
          ));

  // Traffic stops before the next update is due
  stop_cycle = turn_update + TRACK_PERIOD - FIRST_STOP_BEFORE;
  while (g_cycle < stop_cycle) @(negedge clk);
  gen_stop = 1'b1;
  turn_wait_sleep(TURN_LIMIT, sleep_cycle, wake_cycle);
  turn_check_stop(turn_update, sleep_cycle, wake_cycle, "drift_turn_first");
  next_update = track_start_before(1, sleep_cycle);
  tb_check(next_update == turn_update + TRACK_PERIOD, $sformatf(
           "die 1's last update before the idle period started in cycle %0d, expected %0d",
           next_update,
           turn_update + TRACK_PERIOD
           ));
  void'(track_check_period(1, link_cycle, sleep_cycle, "drift_turn_first"));
  wait_cycles(TURN_AFTER_WAKE);
  turn_finish("drift_turn_first");
endtask

task automatic drift_turn_stay();
  int     blocks;
  longint sleep_cycle;
  longint wake_cycle;
  longint catch_up;
  longint idle_cycles [$];
  string  idle_text;
  cfg.st_max_beats = 1;
  blocks = link_plusarg("TURN_EXIT_BLOCKS", TURN_EXIT_DEFAULT);
  wait_configured();
  turn_random_channel();
  turn_spread_channel();
  if (blocks != TURN_EXIT_DEFAULT) begin
    while (!env.st[1].rst_pre) @(posedge clk);
    link_write(1, DRIFT_REG_PM_CTRL, DRIFT_PM_ENABLE | 32'(blocks << 4));
  end

  track_start(1'b0);
  drift_meter_start();
  wait_link_up();
  env.watch_stall = 1'b1;
  tb_note($sformatf("link up in cycle %0d", g_cycle));
  track_read_lanes();
  turn_traffic_start();
  wait_cycles(STAY_TRAFFIC);
  gen_stop = 1'b1;

  // The first idle period is a short one, and each later one follows the
  // catch-up update of a refresh wake by the stay and is a long one
  for (int round = 0; round <= STAY_ROUNDS; round++) begin
    turn_wait_sleep(TURN_LIMIT, sleep_cycle, wake_cycle);
    idle_cycles.push_back(wake_cycle - sleep_cycle);
    turn_check_interval(wake_cycle - sleep_cycle,
                        (round == 0) ? TURN_REFRESH_SHORT : turn_long_interval(blocks), $sformatf(
                        "idle period %0d", round));
    track_wait_start(1, wake_cycle, 2_000, catch_up);
    if (round < STAY_ROUNDS) turn_all_lanes(catch_up + TRACK_STEP);
    tb_note($sformatf(
            "idle period %0d: die 1's samplers off in cycle %0d for %0d cycles, catch-up update in cycle %0d%s",
            round,
            sleep_cycle,
            wake_cycle - sleep_cycle,
            catch_up,
            (round < STAY_ROUNDS) ? ", drift turns after its high walk" : ""
            ));
    while (g_cycle < catch_up + TRACK_STEP + 2 * TRACK_QUIET) @(negedge clk);
    tb_check(track_step_last[1] <= catch_up + TRACK_WALK_END, $sformatf(
             "die 1's monitors walk again in cycle %0d after the catch-up update of cycle %0d",
             track_step_last[1],
             catch_up
             ));
  end
  idle_text = "";
  foreach (idle_cycles[i])
    idle_text = {idle_text, (i > 0) ? ", " : "", $sformatf("%0d", idle_cycles[i])};
  $display(
      "RESULT drift_turn_stay: %0d exit blocks asked by die 1, die 1's samplers off for %s cycles",
      blocks, idle_text);
  wait_cycles(TURN_AFTER_WAKE);
  turn_finish("drift_turn_stay");
endtask

// ============================================================================
// Queue of eye-copy moves at the drift limit
// ============================================================================
// Once the link is up every lane drifts at the specified limit, up in
// direction A to B and down in direction B to A, and traffic runs. Lanes 0 to
// 16 of direction A to B have eyes 50 codes wide centred at 95 - p / 36 codes
// for lane p, which training takes with their high edges at code 119. Every
// lane of direction B to A has an eye 50 codes wide centred at 33 + p / 36,
// with its low edge at code 9. The monitors have no offset, so the lanes of
// a direction fall due within about one update period and a queue of moves
// forms on each die.
//
// A move down at bit offset 31 needs a deskew delay of at least one word, so
// lane 17 of direction A to B arrives last, 200 UI late, with the others at
// most 120 UI late. It sits mid-range (centre 64) and never falls due. A
// move up needs a delay below 8 words, which a spread of 200 UI always
// leaves.
//
// Every lane that falls due must move once, with no move failed and no
// retrain. Every copy jump must fall in a move slot of the update period,
// never in the walks of an update, the updates stay one period apart, and
// the data codes stay within the drift bound.
localparam int MOVES_WIDTH = 50;
localparam real MOVES_CENTRE_HIGH = 95.0;
localparam real MOVES_CENTRE_LOW = 33.0;
localparam real MOVES_CENTRE_MID = 64.0;
localparam int MOVES_LATE_LANE = NUM_PHY_LANES - 1;
localparam int MOVES_LATE_SKEW_UI = 200;
localparam int MOVES_EARLY_SKEW_UI = 120;
localparam int MOVES_LIMIT = 80_000;
localparam int MOVES_AFTER = 2 * TRACK_PERIOD;

task automatic drift_moves();
  longint      start;
  int          total;
  int          jumps;
  int          expected;
  int          moves    [NUM_PHY_LANES];
  int          fails    [NUM_PHY_LANES];
  move_jumps_t seen;
  wait_configured();
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    u_channel.set_skew(0, l, (l == MOVES_LATE_LANE) ? MOVES_LATE_SKEW_UI : $urandom_range(
                       MOVES_EARLY_SKEW_UI));
    u_channel.set_skew(1, l, $urandom_range(MOVES_LATE_SKEW_UI));
    u_channel.set_eye_fine(0, l,
                           (l == MOVES_LATE_LANE) ? MOVES_CENTRE_MID :
                           MOVES_CENTRE_HIGH - real'(l) / real'(2 * NUM_PHY_LANES),
                           MOVES_WIDTH);
    u_channel.set_eye_fine(1, l, MOVES_CENTRE_LOW + real'(l) / real'(2 * NUM_PHY_LANES),
                           MOVES_WIDTH);
    for (int dir = 0; dir < 2; dir++) u_channel.set_mon_offset(dir, l, 0);
  end

  wait_link_up();
  env.watch_stall = 1'b1;
  tb_note($sformatf("link up in cycle %0d", g_cycle));
  turn_check_training();
  for (int d = 0; d < 2; d++) begin
    link_clear_counters(d);
    move_read(d, moves, fails);
  end
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    u_channel.set_drift(0, l, LINK_DRIFT_PERIOD, 1);
    u_channel.set_drift(1, l, LINK_DRIFT_PERIOD, -1);
  end
  track_start(1'b0);
  track_read_lanes();
  drift_meter_start();

  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      // Until every lane that falls due has jumped, and two periods more
      start = g_cycle;
      while (move_jumps.size() < 2 * NUM_PHY_LANES - 1 && g_cycle - start < MOVES_LIMIT) begin
        @(posedge clk);
      end
      wait_cycles(MOVES_AFTER);
      track_stop();
      drift_meter_check("drift_moves");
      for (int dir = 0; dir < 2; dir++) begin
        int d;
        d        = link_rx_die(dir);
        expected = (dir == 0) ? NUM_PHY_LANES - 1 : NUM_PHY_LANES;
        jumps    = track_check_jumps(d, "drift_moves");
        seen     = move_jumps_of(d);
        tb_check(jumps == expected, $sformatf(
                 "die %0d: %0d copy jumps of the data codes, expected %0d", d, jumps, expected));
        move_read(d, moves, fails);
        total = 0;
        for (int l = 0; l < NUM_PHY_LANES; l++) begin
          int due;
          due = (dir == 0 && l == MOVES_LATE_LANE) ? 0 : 1;
          total += moves[l];
          tb_check(moves[l] == due && fails[l] == 0, $sformatf(
                   "die %0d lane %0d: LANE_MOVE reads %0d moves and %0d failed, expected %0d moves",
                   d,
                   l,
                   moves[l],
                   fails[l],
                   due
                   ));
        end
        $display(
            "RESULT drift_moves die %0d: %0d moves, first jump in cycle %0d, last in cycle %0d", d,
            total, (jumps > 0) ? seen[0].cycle : -1, (jumps > 0) ? seen[$].cycle : -1);
        void'(track_check_period(d, start, g_cycle, "drift_moves"));
      end
      gen_stop = 1'b1;
    end
  join
  for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, 0);
  gen_stop = 1'b0;
  drift_link_checks("drift_moves");
endtask

// ============================================================================
// Tracking update period in traffic
// ============================================================================
// Both dies keep every register at its default but PM_ENTRY.TIME, written 0
// so that idle stays off. No lane drifts, the lanes are skewed by up to 200
// UI, and both dies send AXI requests, messages and stream frames. An update
// of die A starts in the first cycle in which one passing lane leaves a
// monitor code that every passing lane has held for 100 cycles, and the
// starts are one update period apart.
localparam logic [15:0] DRIFT_REG_PM_ENTRY = 16'h01E4;
localparam int PERIOD_SKEW_UI = 200;
localparam int PERIOD_UPDATES = 12;

task automatic drift_track_period();
  longint link_cycle;
  longint limit;
  int     gaps;
  int     moves      [NUM_PHY_LANES];
  int     fails      [NUM_PHY_LANES];
  wait_configured();
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      u_channel.set_skew(dir, l, $urandom_range(PERIOD_SKEW_UI));
      u_channel.set_drift(dir, l, 0, 0);
    end
  end
  for (int d = 0; d < 2; d++) begin
    while (!env.st[d].rst_pre) @(posedge clk);
    link_write(d, DRIFT_REG_PM_ENTRY, 32'h0);
  end

  wait_link_up();
  env.watch_stall = 1'b1;
  link_cycle = g_cycle;
  tb_note($sformatf("link up in cycle %0d", link_cycle));
  turn_check_training();
  for (int d = 0; d < 2; d++) move_read(d, moves, fails);
  track_start(1'b1);
  track_read_lanes();
  drift_meter_start();

  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      limit = (PERIOD_UPDATES + 1) * TRACK_PERIOD;
      while (track_starts[0].size() < PERIOD_UPDATES && g_cycle - link_cycle < limit) begin
        @(posedge clk);
      end
      track_stop();
      for (int d = 0; d < 2; d++) begin
        gaps = track_check_period(d, link_cycle, g_cycle, "track_period");
        tb_check(gaps >= PERIOD_UPDATES - 1, $sformatf(
                 "die %0d: %0d update gaps seen in %0d cycles after link-up, expected %0d",
                 d,
                 gaps,
                 g_cycle - link_cycle,
                 PERIOD_UPDATES - 1
                 ));
        move_read(d, moves, fails);
        foreach (moves[l]) begin
          tb_check(moves[l] == 0 && fails[l] == 0, $sformatf(
                   "die %0d lane %0d: %0d moves and %0d failed moves without drift",
                   d,
                   l,
                   moves[l],
                   fails[l]
                   ));
        end
      end
      drift_meter_check("track_period");
      gen_stop = 1'b1;
    end
  join
  gen_stop = 1'b0;
  drift_link_checks("track_period");
endtask

// No CRC error, retrain or link-down on either die, on the wire or in the
// registers
task automatic drift_link_checks(input string label);
  logic [31:0] data;
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_CRC_ERR, data);
    tb_check(data == 0, $sformatf("%s: die %0d: CRC_ERR reads %0d", label, d, data));
    tb_check(u_channel.mon_crc_errors[d] == 0, $sformatf(
             "%s: %s: flit monitor saw %0d flits with a bad CRC",
             label,
             u_channel.dir_name(
                 d
             ),
             u_channel.mon_crc_errors[d]
             ));
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("%s: die %0d: RETRAIN reads %0d", label, d, data));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("%s: die %0d: LINK_DOWN reads %0d", label, d, data));
  end
endtask
