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
