// ============================================================================
// hsd_tb_tests_skew.svh : one lane at the edge of the deskew range
// ============================================================================

// --------------------------------------------------------------------------
// Lane placement
// --------------------------------------------------------------------------
// The other 17 lanes of the direction arrive within 20 UI of each other, at
// base + (13 l mod 21) UI, which gives every lane its own value from 0 to 20.
localparam int SKEW_SPREAD_UI = 20;
localparam int SKEW_LANE_STEP = 13;

// Every lane of the direction gets one usable eye copy, centred at code 67,
// because the copy at code 3 reaches code 0 and the sweep drops it. Every
// lane then samples the same bit of its eye, so the arrivals differ by
// exactly the skews that are set.
localparam int SKEW_EYE_CENTRE = 3;
localparam int SKEW_EYE_WIDTH = 36;

// A lane within 8 words of the others is deskewed. Between 8 and 9 words in
// UI the word distance depends on the bit offsets, so a placement there is
// refused.
localparam int SKEW_RANGE_UI = 8 * WORD_W;
localparam int SKEW_BEYOND_UI = 9 * WORD_W;

localparam int SKEW_POLL_CYCLES = 16;

// Lane status bits
localparam int SKEW_CLK_GOOD = 0;
localparam int SKEW_EYE_PASS = 1;
localparam int SKEW_LOCKED = 2;
localparam int SKEW_DESKEWED = 3;

// --------------------------------------------------------------------------
// Helpers
// --------------------------------------------------------------------------
function automatic int skew_distance(input int a, input int b);
  return (a > b) ? a - b : b - a;
endfunction

// Receive good set of the direction from the placement: the odd lane is left
// out when it lies more than 8 words from every other lane
function automatic phy_mask_t skew_expected_good(input int odd, input int skew[NUM_PHY_LANES]);
  int near;
  int far;
  int distance;
  near = -1;
  far  = 0;
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    if (l == odd) continue;
    distance = skew_distance(skew[odd], skew[l]);
    if (near < 0 || distance < near) near = distance;
    if (distance > far) far = distance;
  end
  if (far <= SKEW_RANGE_UI) return '1;
  if (near < SKEW_BEYOND_UI) begin
    $fatal(1, "lane %0d at %0d UI lies between 8 and 9 words from another lane", odd, skew[odd]);
  end
  return ~(phy_mask_t'(1) << odd);
endfunction

// LANE_STATUS of every lane of die d, against the good set of its receive
// direction. A lane left out only has to show its clock, its eye and no
// deskew.
task automatic skew_check_lanes(input int d, input phy_mask_t good);
  logic [31:0] data;
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    read_reg(d, LINK_REG_LANE_STATUS0 + 16'(8 * l), data);
    tb_check(data[SKEW_CLK_GOOD] && data[SKEW_EYE_PASS], $sformatf(
             "die %0d lane %0d: LANE_STATUS reads %h, clock or eye not good", d, l, data));
    if (good[l]) begin
      tb_check(data[SKEW_LOCKED] && data[SKEW_DESKEWED], $sformatf(
               "die %0d lane %0d: LANE_STATUS reads %h, not locked and deskewed", d, l, data));
    end else begin
      tb_check(!data[SKEW_DESKEWED], $sformatf(
               "die %0d lane %0d: LANE_STATUS reads %h, deskewed beyond the range", d, l, data));
    end
  end
endtask

// Training state of both dies and the odd lane's status, every 16 cycles up
// to the given cycle, with each change printed
task automatic skew_watch(input int rx, input int odd, input longint end_cycle);
  logic [31:0] data;
  logic [31:0] last [2];
  logic [31:0] lane;
  last = '{default: '1};
  while (g_cycle < end_cycle) begin
    for (int d = 0; d < 2; d++) begin
      read_reg(d, REG_LINK_STATUS, data);
      if (data[3:0] != last[d][3:0]) begin
        read_reg(rx, LINK_REG_LANE_STATUS0 + 16'(8 * odd), lane);
        tb_note($sformatf(
                "die %0d: LINK_STATUS %h, die %0d LANE_STATUS%0d %h", d, data, rx, odd, lane));
      end
      last[d] = data;
    end
    wait_cycles(SKEW_POLL_CYCLES);
  end
endtask

// ============================================================================
// One lane far from the others at training
// ============================================================================
// One lane of direction SKEW_DIR (SKEW_LANE) arrives SKEW_UI UI after the
// start of the wire delay, and the other 17 lanes from SKEW_BASE_UI on. A
// lane more than 8 words from the others is repaired like a dead lane, and
// the link trains at full width on the rest within the training-time limit.
// Traffic then runs with the scoreboard and no retrain. With SKEW_WATCH a run
// that misses the limit goes on printing the training states for that many
// cycles.
task automatic test_skew_lane();
  int                     dir;
  int                     rx;
  int                     odd;
  int                     base_ui;
  int                     earliest;
  int                     latest;
  int                     arrival;
  int                     watch;
  int                     skew     [NUM_PHY_LANES];
  phy_mask_t              good     [            2];
  bit                     left_out;
  bit                     up;
  longint                 start;
  longint                 trained;
  logic            [31:0] data;
  logic            [31:0] state    [            2];
  int unsigned            falls    [            2];
  longint unsigned        bytes    [            2];

  dir      = link_plusarg("SKEW_DIR", 0);
  odd      = link_plusarg("SKEW_LANE", 11);
  base_ui  = link_plusarg("SKEW_BASE_UI", 0);
  watch    = link_plusarg("SKEW_WATCH", 0);
  rx       = link_rx_die(dir);
  earliest = -1;
  latest   = -1;

  // Placement, set directly so that no random value is drawn
  wait_configured();
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    skew[l] = base_ui + (SKEW_LANE_STEP * l) % (SKEW_SPREAD_UI + 1);
  end
  skew[odd] = link_plusarg("SKEW_UI", base_ui + 308);
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    u_channel.set_skew(dir, l, skew[l]);
    u_channel.set_eye(dir, l, SKEW_EYE_CENTRE, SKEW_EYE_WIDTH);
    if (l != odd && (earliest < 0 || skew[l] < skew[earliest])) earliest = l;
    if (l != odd && (latest < 0 || skew[l] > skew[latest])) latest = l;
  end
  good      = '{default: '1};
  good[dir] = skew_expected_good(odd, skew);
  left_out  = !good[dir][odd];
  tb_note($sformatf(
          "direction %0d: lane %0d at %0d UI, the others at %0d to %0d UI, %s",
          dir,
          odd,
          skew[odd],
          skew[earliest],
          skew[latest],
          left_out ? "beyond the deskew range" : "within the deskew range"
          ));

  // Active within the training-time limit
  start = (env.reset_end[0] > env.reset_end[1]) ? env.reset_end[0] : env.reset_end[1];
  while (!(env.st[0].link_up && env.st[1].link_up) && g_cycle - start <= cfg.train_limit) begin
    @(posedge clk);
  end
  up = env.st[0].link_up && env.st[1].link_up;
  if (!up) begin
    for (int d = 0; d < 2; d++) read_reg(d, REG_LINK_STATUS, state[d]);
    read_reg(rx, LINK_REG_TRAIN_FAIL, data);
    tb_check(1'b0, $sformatf(
             "link not active %0d cycles after reset: LINK_STATUS %h and %h, die %0d TRAIN_FAIL %0d",
             cfg.train_limit,
             state[0],
             state[1],
             rx,
             data
             ));
    read_reg(rx, LINK_REG_LANE_STATUS0 + 16'(8 * odd), data);
    $display("RESULT skew die %0d LANE_STATUS%0d %h", rx, odd, data);
    skew_check_lanes(rx, good[dir]);
    if (watch > 0) begin
      skew_watch(rx, odd, g_cycle + watch);
      read_reg(rx, LINK_REG_TRAIN_FAIL, data);
      $display("RESULT skew: link active %0b at cycle %0d, die %0d TRAIN_FAIL %0d since the limit",
               env.st[0].link_up && env.st[1].link_up, g_cycle, rx, data);
    end
    return;
  end
  trained = g_cycle - start;
  $display("RESULT skew: link active %0d cycles after reset (limit %0d)", trained, cfg.train_limit);

  // Arrival on the wire as placed
  arrival = u_channel.lane_delay_ui(dir, odd) - u_channel.lane_delay_ui(dir, earliest);
  tb_check(arrival == skew[odd] - skew[earliest], $sformatf(
           "lane %0d arrives %0d UI from lane %0d, placed %0d UI",
           odd,
           arrival,
           earliest,
           skew[odd] - skew[earliest]
           ));

  // Lane status, maps, widths and the lane failure interrupt
  read_reg(rx, LINK_REG_LANE_STATUS0 + 16'(8 * odd), data);
  $display("RESULT skew die %0d LANE_STATUS%0d %h", rx, odd, data);
  skew_check_lanes(rx, good[dir]);
  skew_check_lanes(1 - rx, good[1-dir]);
  check_lane_maps(good);
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_IRQ_STATUS, data);
    $display("RESULT skew die %0d IRQ_STATUS %h", d, data);
    tb_check(data[IRQ_LANE_FAIL] == left_out, $sformatf(
             "die %0d: IRQ_STATUS reads %h, LANE_FAIL expected %0b", d, data, left_out));
    tb_check(data[IRQ_LINK_UP] && !data[IRQ_TRAIN_FAIL] && !data[IRQ_RETRAIN], $sformatf(
             "die %0d: IRQ_STATUS reads %h after one training", d, data));
    link_clear_counters(d);
    falls[d] = env.st[d].link_falls;
    bytes[d] = user_bytes(d);
  end

  // Traffic on the repaired map, nothing lost, repeated or retrained
  env.watch_stall = 1'b1;
  traffic(cfg.axi_count, cfg.msg_count, cfg.frame_count);
  wait_idle(100_000);
  for (int d = 0; d < 2; d++) begin
    tb_check(user_bytes(d) > bytes[d], $sformatf("dir %0d: nothing delivered", d));
    tb_check(env.axi_model[d].lost == 0 && env.msg_model[d].lost == 0 && env.st_model[d].lost == 0,
             $sformatf(
             "dir %0d: lost %0d AXI requests, %0d messages and %0d frames",
             d,
             env.axi_model[d].lost,
             env.msg_model[d].lost,
             env.st_model[d].lost
             ));
    tb_check(env.st[d].link_falls == falls[d], $sformatf(
             "die %0d: o_link_up fell %0d times under traffic", d, env.st[d].link_falls - falls[d]
             ));
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d", d, data));
    read_reg(d, LINK_REG_TRAIN_FAIL, data);
    tb_check(data == 0, $sformatf("die %0d: TRAIN_FAIL reads %0d", d, data));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d", d, data));
    read_reg(d, REG_CRC_ERR, data);
    tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d", d, data));
  end
endtask

// ============================================================================
// Drift on the lane left out
// ============================================================================
// The odd lane gets an eye centred at code 31, so training takes the copy at
// 95 and its high edge starts about 10 codes below the move threshold of
// 122. The eye is placed before training and drifts only after link-up, so
// the deskew placement is that of the other skew tests. At the specified
// limit of one code per 8,192 cycles the edge reaches 122 about 82,000
// cycles into the drift and code 127 about 123,000 cycles into it.
localparam int SKEW_DRIFT_CENTRE = 31;
localparam int SKEW_DRIFT_CYCLES = 140_000;
localparam int SKEW_HOLD_POLL = 256;

localparam int SKEW_PM_HOLD = 20;
localparam int SKEW_PM_PARTNER_HOLD = 21;

// Placement of test_skew_lane with the odd lane's eye at SKEW_DRIFT_CENTRE,
// then training within the limit and the lane checks of both dies
task automatic skew_drift_train(input int dir, input int odd, output phy_mask_t good[2],
                                output bit up);
  int     rx;
  int     skew  [NUM_PHY_LANES];
  longint start;

  rx = link_rx_die(dir);
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    skew[l] = (SKEW_LANE_STEP * l) % (SKEW_SPREAD_UI + 1);
  end
  skew[odd] = link_plusarg("SKEW_UI", 308);
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    u_channel.set_skew(dir, l, skew[l]);
    u_channel.set_eye(dir, l, SKEW_EYE_CENTRE, SKEW_EYE_WIDTH);
  end
  u_channel.set_eye(dir, odd, SKEW_DRIFT_CENTRE, SKEW_EYE_WIDTH);
  good      = '{default: '1};
  good[dir] = skew_expected_good(odd, skew);
  tb_check(!good[dir][odd], $sformatf(
           "lane %0d at %0d UI is not beyond the deskew range", odd, skew[odd]));

  start = (env.reset_end[0] > env.reset_end[1]) ? env.reset_end[0] : env.reset_end[1];
  while (!(env.st[0].link_up && env.st[1].link_up) && g_cycle - start <= cfg.train_limit) begin
    @(posedge clk);
  end
  up = env.st[0].link_up && env.st[1].link_up;
  tb_check(up, $sformatf("link not active %0d cycles after reset", cfg.train_limit));
  if (!up) return;
  $display("RESULT skew_drift: link active %0d cycles after reset, lane %0d data code %0d",
           g_cycle - start, odd, u_channel.applied_code(dir, odd));
  skew_check_lanes(rx, good[dir]);
  skew_check_lanes(1 - rx, good[1-dir]);
  check_lane_maps(good);
endtask

// First fall of o_link_up on either die, with the odd lane's eye at that
// point. No register is read here, because the test polls PM_STATUS at the
// same time.
task automatic skew_drift_watch(input int dir, input int odd, input longint end_cycle,
                                output longint fall);
  fall = -1;
  while (g_cycle < end_cycle) begin
    @(posedge clk);
    if (fall < 0 && !(env.st[0].link_up && env.st[1].link_up)) begin
      fall = g_cycle;
      $display("RESULT skew_drift: link left active in cycle %0d, lane %0d eye centre %0d", fall,
               odd, u_channel.eye_centre(dir, odd));
    end
  end
endtask

// Flits with hold set on the wire from the receiving die since the snapshot
function automatic void skew_hold_flit_check(input string label, input int dir,
                                             input longint unsigned snapshot);
  longint unsigned seen;
  seen = u_channel.mon_hold_flits[1-dir] - snapshot;
  $display("RESULT %s: %0d flits with hold set from die %0d", label, seen, link_rx_die(dir));
  tb_check(seen == 0, $sformatf(
           "%s: die %0d sent %0d flits with hold set", label, link_rx_die(dir), seen));
endfunction

// Retrain, link-down and CRC counters and the retrain cause of both dies
task automatic skew_drift_link_checks(input string label, input int unsigned falls[2]);
  logic [31:0] data;
  for (int d = 0; d < 2; d++) begin
    tb_check(env.st[d].link_falls == falls[d], $sformatf(
             "%s: die %0d: o_link_up fell %0d times", label, d, env.st[d].link_falls - falls[d]));
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("%s: die %0d: RETRAIN reads %0d", label, d, data));
    check_retrain_cause(d, CAUSE_NONE, label);
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("%s: die %0d: LINK_DOWN reads %0d", label, d, data));
    read_reg(d, REG_CRC_ERR, data);
    tb_check(data == 0, $sformatf("%s: die %0d: CRC_ERR reads %0d", label, d, data));
  end
endtask

// --------------------------------------------------------------------------
// Drift under traffic with idle off
// --------------------------------------------------------------------------
// The odd lane's eye drifts up through the move threshold and past the
// range end while the other 17 lanes hold still and carry traffic. A lane
// outside the receive good set takes no move and requests no retrain, so the
// link stays active and the scoreboard sees every item once.
task automatic test_skew_drift();
  int              dir;
  int              rx;
  int              odd;
  int              period;
  bit              up;
  longint          start;
  longint          fall;
  phy_mask_t       good       [2];
  int unsigned     falls      [2];
  longint unsigned bytes      [2];
  longint unsigned hold_flits;

  dir    = link_plusarg("SKEW_DIR", 0);
  odd    = link_plusarg("SKEW_LANE", 11);
  period = link_plusarg("SKEW_DRIFT_PERIOD", LINK_DRIFT_PERIOD);
  rx     = link_rx_die(dir);

  wait_configured();
  for (int d = 0; d < 2; d++) begin
    while (!env.st[d].rst_pre) @(posedge clk);
    link_write(d, IDLE_REG_CTRL, IDLE_CTRL_OFF);
  end
  skew_drift_train(dir, odd, good, up);
  if (!up) return;

  // Counters from link-up on
  for (int d = 0; d < 2; d++) begin
    link_clear_counters(d);
    falls[d] = env.st[d].link_falls;
    bytes[d] = user_bytes(d);
  end
  env.watch_stall = 1'b1;
  drift_meter_skip[rx][odd] = 1'b1;
  drift_meter_start();

  // Drift window under traffic
  hold_flits = u_channel.mon_hold_flits[1-dir];
  u_channel.set_drift(dir, odd, period, 1);
  start = g_cycle;
  tb_note($sformatf(
          "lane %0d drifting up one code per %0d cycles from centre %0d",
          odd,
          period,
          u_channel.eye_centre(
              dir, odd
          )
          ));
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      skew_drift_watch(dir, odd, start + SKEW_DRIFT_CYCLES, fall);
      gen_stop = 1'b1;
    end
  join
  u_channel.set_drift(dir, odd, 0, 0);
  $display("RESULT skew_drift: lane %0d eye centre %0d after %0d cycles of drift", odd,
           u_channel.eye_centre(dir, odd), g_cycle - start);
  gen_stop = 1'b0;
  wait_idle(100_000);
  drift_meter_check("skew_drift");
  drift_meter_skip[rx][odd] = 1'b0;

  // Nothing lost, no retrain, the same 17 lanes
  for (int d = 0; d < 2; d++) begin
    tb_check(user_bytes(d) > bytes[d], $sformatf("dir %0d: nothing delivered", d));
    tb_check(env.axi_model[d].lost == 0 && env.msg_model[d].lost == 0 && env.st_model[d].lost == 0,
             $sformatf(
             "dir %0d: lost %0d AXI requests, %0d messages and %0d frames",
             d,
             env.axi_model[d].lost,
             env.msg_model[d].lost,
             env.st_model[d].lost
             ));
  end
  tb_check(fall < 0, $sformatf(
           "link left active in cycle %0d, %0d cycles into the drift", fall, fall - start));
  skew_hold_flit_check("skew_drift", dir, hold_flits);
  skew_drift_link_checks("skew_drift", falls);
  skew_check_lanes(rx, good[dir]);
  check_lane_maps(good);
endtask

// --------------------------------------------------------------------------
// Drift on a quiet link with idle at its defaults
// --------------------------------------------------------------------------
// With no other lane due, the receiving die raises no HOLD, so the partner's
// transmitter keeps the residency of a quiet link. PM_STATUS is polled for
// HOLD on the receiving die and PARTNER_HOLD on the partner, the flit monitor
// counts flits with hold set from the receiving die, and both
// transmitters must spend the residency target in electrical idle, from
// PM_TX_IDLE_CYCLES and at the port.
task automatic test_skew_idle();
  int                     dir;
  int                     rx;
  int                     tx;
  int                     odd;
  int                     period;
  bit                     up;
  longint                 start;
  longint                 fall;
  longint                 first_hold;
  longint                 port       [2];
  int                     holds      [2];
  real                    rate;
  phy_mask_t              good       [2];
  int unsigned            falls      [2];
  logic            [31:0] data;
  logic            [31:0] count      [2];
  longint unsigned        hold_flits;

  dir    = link_plusarg("SKEW_DIR", 0);
  odd    = link_plusarg("SKEW_LANE", 11);
  period = link_plusarg("SKEW_DRIFT_PERIOD", LINK_DRIFT_PERIOD);
  rx     = link_rx_die(dir);
  tx     = 1 - rx;

  wait_configured();
  skew_drift_train(dir, odd, good, up);
  if (!up) return;
  for (int d = 0; d < 2; d++) begin
    link_clear_counters(d);
    falls[d] = env.st[d].link_falls;
  end
  env.watch_stall = 1'b1;

  // Both transmitters idle before the window
  start = g_cycle;
  while (!(idle_tx_mask(
      0
  ) == '1 && idle_tx_mask(
      1
  ) == '1) && g_cycle - start < IDLE_ENTRY_LIMIT) begin
    @(posedge clk);
  end
  tb_check(idle_tx_mask(0) == '1 && idle_tx_mask(1) == '1, $sformatf(
           "transmitters not idle %0d cycles after link-up", IDLE_ENTRY_LIMIT));

  // Drift window
  for (int d = 0; d < 2; d++) read_reg(d, IDLE_COUNTER_ADDR[IDLE_CNT_TX_CYCLES], data);
  hold_flits = u_channel.mon_hold_flits[1-dir];
  u_channel.set_drift(dir, odd, period, 1);
  start      = g_cycle;
  first_hold = -1;
  port       = '{0, 0};
  holds      = '{0, 0};
  tb_note($sformatf(
          "lane %0d drifting up one code per %0d cycles from centre %0d",
          odd,
          period,
          u_channel.eye_centre(
              dir, odd
          )
          ));
  fork
    skew_drift_watch(dir, odd, start + SKEW_DRIFT_CYCLES, fall);
    while (g_cycle < start + SKEW_DRIFT_CYCLES) begin
      @(posedge clk);
      for (int d = 0; d < 2; d++) if (idle_tx_mask(d) == '1) port[d]++;
    end
    while (g_cycle < start + SKEW_DRIFT_CYCLES) begin
      wait_cycles(SKEW_HOLD_POLL);
      read_reg(rx, IDLE_REG_STATUS, data);
      if (data[SKEW_PM_HOLD]) holds[0]++;
      if (data[SKEW_PM_HOLD] && first_hold < 0) first_hold = g_cycle;
      read_reg(tx, IDLE_REG_STATUS, data);
      if (data[SKEW_PM_PARTNER_HOLD]) holds[1]++;
    end
  join
  for (int d = 0; d < 2; d++) read_reg(d, IDLE_COUNTER_ADDR[IDLE_CNT_TX_CYCLES], count[d]);
  u_channel.set_drift(dir, odd, 0, 0);

  // HOLD and residency
  $display(
      "RESULT skew_idle: die %0d HOLD in %0d polls (first in cycle %0d), die %0d PARTNER_HOLD in %0d polls",
      rx, holds[0], first_hold, tx, holds[1]);
  tb_check(holds[0] == 0 && holds[1] == 0, $sformatf(
           "die %0d HOLD set in %0d polls from cycle %0d, die %0d PARTNER_HOLD in %0d polls",
           rx,
           holds[0],
           first_hold,
           tx,
           holds[1]
           ));
  skew_hold_flit_check("skew_idle", dir, hold_flits);
  for (int d = 0; d < 2; d++) begin
    rate = real'(count[d]) / real'(SKEW_DRIFT_CYCLES);
    $display("RESULT skew_idle die %0d transmitter from PM_TX_IDLE_CYCLES %0.4f (target %0.2f)", d,
             rate, IDLE_RESIDENCY_TARGET);
    tb_check(rate >= IDLE_RESIDENCY_TARGET, $sformatf(
             "die %0d: residency %0.4f from PM_TX_IDLE_CYCLES", d, rate));
    rate = real'(port[d]) / real'(SKEW_DRIFT_CYCLES);
    $display("RESULT skew_idle die %0d transmitter at the port %0.4f (target %0.2f)", d, rate,
             IDLE_RESIDENCY_TARGET);
    tb_check(rate >= IDLE_RESIDENCY_TARGET, $sformatf(
             "die %0d: residency %0.4f at the port", d, rate));
  end
  tb_check(fall < 0, $sformatf(
           "link left active in cycle %0d, %0d cycles into the drift", fall, fall - start));
  skew_drift_link_checks("skew_idle", falls);

  // Traffic on the same map afterwards
  traffic(cfg.axi_count / 4, cfg.msg_count / 4, cfg.frame_count / 4);
  wait_idle(100_000);
  for (int d = 0; d < 2; d++) begin
    tb_check(env.axi_model[d].lost == 0 && env.msg_model[d].lost == 0 && env.st_model[d].lost == 0,
             $sformatf(
             "dir %0d: lost %0d AXI requests, %0d messages and %0d frames",
             d,
             env.axi_model[d].lost,
             env.msg_model[d].lost,
             env.st_model[d].lost
             ));
  end
  check_lane_maps(good);
endtask
