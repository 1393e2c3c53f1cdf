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

bit     drift_meter_on;
bit     drift_meter_skip [2][NUM_PHY_LANES];
real    drift_worst      [2];
int     drift_worst_lane [2];
int     drift_worst_code [2];
real    drift_worst_eye  [2];
longint drift_worst_cycle[2];
longint drift_lane_cycles[2];
longint drift_over       [2];

task automatic drift_meter_step();
  for (int dir = 0; dir < 2; dir++) begin
    int rx;
    rx = link_rx_die(dir);
    if (!env.st[rx].link_up) continue;
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      int  code;
      real offset;
      real distance;
      if (drift_meter_skip[rx][l] || u_channel.rx_valid_r[dir][l] !== 1'b1) continue;
      drift_lane_cycles[dir]++;
      code     = u_channel.applied_code(dir, l);
      offset   = u_channel.centre_offset(dir, l, code);
      distance = (offset < 0.0) ? -offset : offset;
      if (distance >= DRIFT_DISTANCE_LIMIT) drift_over[dir]++;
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
  end
  drift_meter_on = 1'b1;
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
    $display(
        "RESULT %s %s: worst distance %0.2f codes (limit %0.2f), die %0d lane %0d cycle %0d, code %0d, centre %0.2f, %0d of %0d lane cycles at the limit",
        label, u_channel.dir_name(dir), drift_worst[dir], DRIFT_DISTANCE_LIMIT, link_rx_die(dir),
        drift_worst_lane[dir], drift_worst_cycle[dir], drift_worst_code[dir],
        drift_worst_eye[dir], drift_over[dir], drift_lane_cycles[dir]);
    tb_check(drift_lane_cycles[dir] > 0, $sformatf(
             "%s: no lane cycle with flits measured", u_channel.dir_name(dir)));
    tb_check(drift_worst[dir] < DRIFT_DISTANCE_LIMIT, $sformatf(
             "%s: data code %0d of lane %0d on die %0d is %0.2f codes from the eye centre %0.2f in cycle %0d",
             u_channel.dir_name(dir), drift_worst_code[dir], drift_worst_lane[dir],
             link_rx_die(dir), drift_worst[dir], drift_worst_eye[dir], drift_worst_cycle[dir]));
  end
endfunction
