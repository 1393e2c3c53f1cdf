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
// the start of the next update. Idle then begins before the update after that
// takes its results, and the refresh wakes the direction a whole refresh period
// later. The run ends 1,000 cycles after that wake, past the catch-up updates.
//
// Update starts are taken from die B's monitor code of the lane, which leaves
// its park code in the first cycle of an update and then changes every 25
// cycles until it parks again (Physical Layer, Eye Training, Tracking).
localparam int TURN_WIDTH = 30;
localparam int TURN_OFFSET = -2;
localparam real TURN_CENTRE = 86.45;
localparam int TURN_CENTRE_CYCLE = 32_090;
localparam int TURN_STOP_AFTER = 3_800;
localparam int TURN_GAP_MIN = 10;
localparam int TURN_GAP_MAX = 30;
localparam int TURN_UPDATE_QUIET = 100;
localparam int TURN_AFTER_WAKE = 1_000;
localparam int TURN_LIMIT = 40_000;

int turn_lane;
bit turn_watch_on;
longint turn_update_start;

// Update starts of die B's lane
task automatic turn_watch_updates();
  logic [6:0] code;
  int         quiet;
  code  = b_phy_mon_code[turn_lane];
  quiet = 0;
  while (turn_watch_on) begin
    @(negedge clk);
    if (b_phy_mon_code[turn_lane] != code) begin
      if (quiet >= TURN_UPDATE_QUIET) begin
        turn_update_start = g_cycle;
      end
      quiet = 0;
    end else begin
      quiet++;
    end
    code = b_phy_mon_code[turn_lane];
  end
endtask

task automatic turn_traffic(input int d, input int kind);
  while (!gen_stop) begin
    wait_cycles($urandom_range(TURN_GAP_MAX, TURN_GAP_MIN));
    if (gen_stop) break;
    idle_push_one(d, kind);
  end
endtask

task automatic test_drift_turn();
  real           centre;
  longint        turn_cycle;
  longint        step_update;
  longint        stop_cycle;
  longint        sleep_cycle;
  longint        wake_cycle;
  longint        start;
  logic   [ 6:0] code;
  logic   [31:0] data;
  turn_lane = link_plusarg("TURN_LANE", 0);
  cfg.st_max_beats = 1;
  wait_configured();
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      u_channel.eye_width[dir][l] = $urandom_range(DRIFT_IDLE_WIDTH_MAX, DRIFT_IDLE_WIDTH_MIN);
      u_channel.set_mon_offset(dir, l, $urandom_range(2 * DRIFT_IDLE_OFFSET) - DRIFT_IDLE_OFFSET);
    end
    u_channel.set_drift_all(dir, LINK_DRIFT_PERIOD);
  end
  centre = TURN_CENTRE + real'(TURN_CENTRE_CYCLE - g_cycle) / real'(LINK_DRIFT_PERIOD);
  u_channel.set_eye_fine(0, turn_lane, centre, TURN_WIDTH);
  u_channel.set_mon_offset(0, turn_lane, TURN_OFFSET);
  u_channel.set_drift(0, turn_lane, LINK_DRIFT_PERIOD, -1);

  // Starts seen in training are never used, because the turn comes after
  // link-up and the monitor code is quiet before every update
  turn_update_start = -1;
  turn_watch_on     = 1'b1;
  fork
    turn_watch_updates();
  join_none
  drift_meter_start();
  wait_link_up();
  env.watch_stall = 1'b1;
  tb_note($sformatf("link up in cycle %0d", g_cycle));
  fork
    turn_traffic(0, 0);
    turn_traffic(0, 1);
    turn_traffic(0, 3);
    turn_traffic(1, 0);
    turn_traffic(1, 1);
    turn_traffic(1, 3);
  join_none

  // Turn at the first step down of the data code
  start      = g_cycle;
  code       = b_phy_data_code[turn_lane];
  turn_cycle = -1;
  while (turn_cycle < 0 && g_cycle - start < TURN_LIMIT) begin
    @(negedge clk);
    if (b_phy_data_code[turn_lane] < code) begin
      turn_cycle  = g_cycle;
      step_update = turn_update_start;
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
  while (turn_update_start <= turn_cycle && g_cycle - start < TURN_LIMIT) @(negedge clk);
  stop_cycle = turn_update_start + TURN_STOP_AFTER;
  tb_note(
      $sformatf(
      "next update starts in cycle %0d, traffic stops in cycle %0d", turn_update_start, stop_cycle
      ));
  while (g_cycle < stop_cycle) @(negedge clk);
  gen_stop = 1'b1;

  // Die B's samplers of the lane sleep and wake for the refresh
  sleep_cycle = -1;
  wake_cycle = -1;
  while (wake_cycle < 0 && g_cycle - stop_cycle < TURN_LIMIT) begin
    @(negedge clk);
    if (sleep_cycle < 0 && b_phy_rx_low_power[turn_lane] === 1'b1) sleep_cycle = g_cycle;
    if (sleep_cycle >= 0 && b_phy_rx_low_power[turn_lane] === 1'b0) wake_cycle = g_cycle;
  end
  tb_check(wake_cycle >= 0, "die 1's receiver did not sleep and wake after the traffic stopped");
  tb_note($sformatf(
          "die 1's samplers of lane %0d off in cycle %0d, on again in cycle %0d",
          turn_lane,
          sleep_cycle,
          wake_cycle
          ));
  wait_cycles(TURN_AFTER_WAKE);
  turn_watch_on = 1'b0;
  drift_meter_check("drift_turn");

  for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, 0);
  gen_stop = 1'b0;
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      read_reg(d, LINK_REG_LANE_STATUS0 + 16'(8 * l), data);
      tb_check(data[1], $sformatf("die %0d: lane %0d failed eye training", d, l));
    end
  end
  drift_link_checks("drift_turn");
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
