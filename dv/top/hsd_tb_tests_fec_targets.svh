// ============================================================================
// hsd_tb_tests_fec_targets.svh : lane FEC throughput, goodput and training
// ============================================================================

// --------------------------------------------------------------------------
// Targets
// --------------------------------------------------------------------------
localparam int FEC_PARITY_FULL = 16;

localparam real FEC_SLOT_TARGET = 0.97;
localparam real FEC_GOODPUT_TARGET = 0.99;
localparam real FEC_BIT_ERROR_RATE = 1.0e-5;
localparam int FEC_TRAIN_TARGET = 60_000;
localparam int FEC_ROUND_TRIP_BUDGET = 56;

// 60 bytes of slot space per cycle at 400 MHz
localparam real FEC_SLOT_GBPS = 192.0;

// At 1e-5 per bit a saturated direction takes about 1,150 bit errors in
// 200,000 cycles. Far fewer means that the errors were not injected.
localparam int FEC_MIN_BIT_ERRORS = 500;

localparam int FEC_IDLE_ROUNDS = 6;
localparam int FEC_IDLE_LIMIT = 20_000;
localparam int FEC_DRIFT_LANE = 3;
localparam int FEC_DRIFT_PERIOD = 2_048;
localparam int FEC_DRIFT_LIMIT = 80_000;

real fec_bit_error_rate;

// Window of the error-free run, and the link falls of the run with errors
goodput_count_t fec_clean_window[2];
int unsigned fec_window_falls[2];

// --------------------------------------------------------------------------
// Request and status
// --------------------------------------------------------------------------
// The request must reach both dies before eye training, whose steps take
// the mismatch limit of the request, and before lane repair reports it
task automatic fec_request_at_reset(input bit on);
  logic [31:0] data;
  wait_configured();
  for (int d = 0; d < 2; d++) begin
    while (!env.st[d].rst_pre) @(posedge clk);
    fec_request(d, on);
    read_reg(d, FEC_REG_CTRL, data);
    tb_check(data == (on ? (FEC_CTRL_RESET | FEC_CTRL_REQUEST) : FEC_CTRL_RESET), $sformatf(
             "die %0d: FEC_CTRL reads %h after the write", d, data));
    read_reg(d, REG_LINK_STATUS, data);
    tb_check(
        data[3:0] < 4'(LT_DLL_TRAIN), $sformatf(
        "die %0d: FEC request written in training state %0d, after eye training began", d, data[3:0]
        ));
  end
  tb_note($sformatf("FEC %s on both dies before training", on ? "requested" : "not requested"));
endtask

// Both directions with FEC at full width on all 18 lanes, or both without
task automatic fec_check_status(input bit on, input string when);
  logic [31:0] data;
  int          parity;
  parity = on ? FEC_PARITY_FULL : FEC_NO_LANE;
  for (int d = 0; d < 2; d++) begin
    read_reg(d, FEC_REG_STATUS, data);
    $display("RESULT fec_status die %0d %s: TX_ON %0b RX_ON %0b PARTNER_REQUEST %0b parity %0d/%0d",
             d, when, data[0], data[1], data[2], data[12:8], data[20:16]);
    tb_check(data[0] == on && data[1] == on && data[2] == on, $sformatf(
             "die %0d: FEC_STATUS reads %h %s, TX_ON, RX_ON and PARTNER_REQUEST expected %0b",
             d,
             data,
             when,
             on
             ));
    tb_check(int'(data[12:8]) == parity && int'(data[20:16]) == parity, $sformatf(
             "die %0d: FEC_STATUS reads parity lanes %0d and %0d %s, expected %0d",
             d,
             data[12:8],
             data[20:16],
             when,
             parity
             ));
  end
endtask

// --------------------------------------------------------------------------
// Counters against the prediction
// --------------------------------------------------------------------------
task automatic fec_windows_start();
  for (int dir = 0; dir < 2; dir++) fec_window_start(dir);
endtask

// The wire must be free of errors for the settling time before this
task automatic fec_windows_check(input string label, output longint unsigned corrected[2],
                                 output longint unsigned uncorrectable[2]);
  for (int dir = 0; dir < 2; dir++) fec_check(dir, label, corrected[dir], uncorrectable[dir]);
endtask

// --------------------------------------------------------------------------
// Plusargs
// --------------------------------------------------------------------------
function automatic void fec_read_plusargs();
  fec_bit_error_rate = FEC_BIT_ERROR_RATE;
  if ($value$plusargs("BIT_ERROR_RATE=%f", fec_bit_error_rate)) begin
    tb_note($sformatf("bit error rate %g", fec_bit_error_rate));
  end
endfunction

function automatic void fec_set_errors(input real rate, input longint unsigned seed);
  for (int dir = 0; dir < 2; dir++) begin
    u_channel.set_error_seed(dir, mix64(seed ^ 64'(dir)));
    u_channel.set_ber(dir, rate);
  end
endfunction

// ==========================================================================
// Throughput with FEC in both directions
// ==========================================================================
// The measure of the throughput test, with FEC requested before training.
// Slot capacity is the 192 Gb/s of payload.
task automatic test_fec_throughput();
  longint unsigned bytes        [2];
  longint unsigned used         [2];
  longint unsigned flits        [2];
  longint unsigned corrected    [2];
  longint unsigned uncorrectable[2];
  real             slot_rate;
  real             user_rate;
  saturate();
  cfg.write_percent = 50;
  cfg.max_len       = 63;
  fec_request_at_reset(1'b1);
  wait_link_up();
  env.watch_stall = 1'b1;
  fec_check_status(1'b1, "after link-up");
  fec_windows_start();
  fork
    saturate_traffic();
    begin
      wait_cycles(5_000);
      measure(cfg.measure_cycles, bytes, used, flits);
      for (int d = 0; d < 2; d++) begin
        slot_rate = real'(used[d]) / (15.0 * real'(cfg.measure_cycles) / 4.0);
        user_rate = real'(bytes[d]) / real'(cfg.measure_cycles);
        $display(
            "RESULT fec_slot_use dir %0d %0.4f of slot capacity, %0.1f of %0.0f Gb/s (%0d slots, %0d flits in %0d cycles, target %0.2f)",
            d, slot_rate, slot_rate * FEC_SLOT_GBPS, FEC_SLOT_GBPS, used[d], flits[d],
            cfg.measure_cycles, FEC_SLOT_TARGET);
        $display("RESULT fec_user_data dir %0d %0.2f bytes per cycle, %0.1f Gb/s", d, user_rate,
                 user_rate * 8.0 * 0.4);
        tb_check(slot_rate >= FEC_SLOT_TARGET, $sformatf(
                 "dir %0d: slot use %0.4f with FEC, below %0.2f", d, slot_rate, FEC_SLOT_TARGET));
      end
      gen_stop = 1'b1;
    end
  join
  fec_check_status(1'b1, "after the window");
  fec_windows_check("fec_throughput", corrected, uncorrectable);
endtask

// ==========================================================================
// Round trip with FEC in both directions
// ==========================================================================
task automatic test_fec_round_trip();
  phy_mask_t good[2];
  good = '{default: '1};
  fec_request_at_reset(1'b1);
  wait_link_up();
  env.watch_stall = 1'b1;
  fec_check_status(1'b1, "after link-up");
  check_lane_maps(good);
  round_trip_clear();
  round_trip_on = 1'b1;
  traffic(cfg.axi_count, cfg.msg_count, cfg.frame_count);
  round_trip_on = 1'b0;
  round_trip_report("fec_full_width");
  $display("RESULT round_trip fec_full_width budget about %0d cycles", FEC_ROUND_TRIP_BUDGET);
endtask

// ==========================================================================
// Goodput under random bit errors
// ==========================================================================
// Figures of the window, printed as it closes, because a run without FEC
// may not reach the end of its drain
function automatic void fec_goodput_window(input string label, input goodput_count_t opening[2],
                                           input goodput_count_t closing[2],
                                           input longint unsigned bit_errors[2]);
  longint unsigned bytes;
  real             ratio;
  for (int d = 0; d < 2; d++) begin
    bytes = closing[d].bytes - opening[d].bytes;
    ratio = real'(bytes) / real'((fec_clean_window[d].bytes > 0) ? fec_clean_window[d].bytes : 1);
    $display(
        "RESULT fec_goodput %s dir %0d %0.4f of the error-free run (%0d and %0d bytes in %0d cycles, bit error rate %g, target %0.2f)",
        label, d, ratio, bytes, fec_clean_window[d].bytes, cfg.measure_cycles, fec_bit_error_rate,
        FEC_GOODPUT_TARGET);
    $display(
        "RESULT fec_goodput %s dir %0d %0d bit errors, %0d flits broken, %0d wire replays, o_link_up of die %0d fell %0d times, link %s at the window's end",
        label, d, bit_errors[d], closing[d].errors - opening[d].errors,
        closing[d].replays - opening[d].replays, 1 - d, fec_window_falls[1-d],
        env.st[1-d].link_up ? "up" : "down");
  end
endfunction

// The goodput test's generators and window, with bit errors on every lane
// instead of flit errors. The FEC counters and the error log start with
// the run and are compared once the link is quiet.
task automatic fec_goodput_run(
    input int run, input real rate, input string label, output goodput_count_t window[2],
    output longint unsigned bit_errors[2], output longint unsigned corrected[2],
    output longint unsigned uncorrectable[2]);
  longint          start;
  goodput_count_t  opening     [2];
  goodput_count_t  closing     [2];
  longint unsigned bits_opening[2];
  int unsigned     falls       [2];
  gen_stop = 1'b0;
  start    = g_cycle;
  fork
    goodput_die_traffic(run, 0);
    goodput_die_traffic(run, 1);
    begin
      sel_counters_start();
      fec_windows_start();
      while (g_cycle < start + GOODPUT_WARMUP_CYCLES) @(posedge clk);
      for (int d = 0; d < 2; d++) begin
        opening[d]      = goodput_sample(d);
        bits_opening[d] = u_channel.bit_errors[d];
        falls[d]        = env.st[d].link_falls;
      end
      goodput_window_open = 1'b1;
      if (rate > 0.0) fec_set_errors(rate, goodput_error_seed);
      wait_cycles(cfg.measure_cycles);
      fec_set_errors(0.0, goodput_error_seed);
      for (int d = 0; d < 2; d++) begin
        closing[d]    = goodput_sample(d);
        bit_errors[d] = u_channel.bit_errors[d] - bits_opening[d];
        fec_window_falls[d] = env.st[d].link_falls - falls[d];
      end
      if (run == 1) fec_goodput_window(label, opening, closing, bit_errors);
      goodput_window_open = 1'b0;
      if (run == 1) goodput_spare = goodput_fewest_spare();
      wait_cycles(GOODPUT_TAIL_CYCLES);
      gen_stop = 1'b1;
    end
  join
  sel_wait_quiet();
  sel_counters_read();
  fec_windows_check(label, corrected, uncorrectable);

  for (int d = 0; d < 2; d++) begin
    window[d].bytes   = closing[d].bytes - opening[d].bytes;
    window[d].flits   = closing[d].flits - opening[d].flits;
    window[d].errors  = closing[d].errors - opening[d].errors;
    window[d].replays = closing[d].replays - opening[d].replays;
  end
endtask

// Goodput against an error-free run of the same traffic, FEC requested on
// both dies unless +FEC_OFF. Counts of direction d come from die d as
// transmitter and from its partner as receiver.
task automatic test_fec_goodput();
  goodput_count_t         clean        [2];
  goodput_count_t         noisy        [2];
  longint unsigned        clean_bits   [2];
  longint unsigned        noisy_bits   [2];
  longint unsigned        corrected    [2];
  longint unsigned        uncorrectable[2];
  logic            [31:0] data;
  real                    ratio;
  int                     partner;
  bit                     fec_on;
  string                  label;
  fec_on = !$test$plusargs("FEC_OFF");
  label  = fec_on ? "fec_on" : "fec_off";
  saturate();
  cfg.max_len = 63;
  goodput_seeds();
  fec_read_plusargs();
  fec_request_at_reset(fec_on);
  wait_link_up();
  env.watch_stall = 1'b1;
  fec_check_status(fec_on, "after link-up");
  for (int d = 0; d < 2; d++) link_clear_counters(d);

  // Error-free reference
  fec_goodput_run(0, 0.0, {label, "_clean"}, clean, clean_bits, corrected, uncorrectable);
  fec_clean_window = clean;
  for (int d = 0; d < 2; d++) begin
    tb_check(clean_bits[d] == 0 && clean[d].errors == 0 && sel_count[1-d][SEL_CNT_CRC_ERR] == 0,
             $sformatf(
             "dir %0d: %0d bit errors and %0d CRC errors in the error-free run",
             d,
             clean_bits[d],
             sel_count[1-d][SEL_CNT_CRC_ERR]
             ));
    tb_check(corrected[d] == 0 && uncorrectable[d] == 0, $sformatf(
             "dir %0d: FEC_CORRECTED %0d and FEC_UNCORRECTABLE %0d in the error-free run",
             d,
             corrected[d],
             uncorrectable[d]
             ));
  end

  // Same traffic with bit errors
  fec_goodput_run(1, fec_bit_error_rate, label, noisy, noisy_bits, corrected, uncorrectable);
  tb_check(goodput_replayed > 0 && goodput_fresh == 0, $sformatf(
           "%0d items offered again, %0d made anew in the window of the run with errors",
           goodput_replayed,
           goodput_fresh
           ));
  tb_note($sformatf("at least %0d items left per generator at the window's end", goodput_spare));

  for (int d = 0; d < 2; d++) begin
    partner = 1 - d;
    ratio   = real'(noisy[d].bytes) / real'((clean[d].bytes > 0) ? clean[d].bytes : 1);
    $display(
        "RESULT fec_goodput %s dir %0d CRC_ERR %0d, REPLAY %0d, RETRANSMIT %0d, RETRAIN %0d and %0d, LINK_DOWN %0d and %0d",
        label, d, sel_count[partner][SEL_CNT_CRC_ERR], sel_count[d][SEL_CNT_REPLAY],
        sel_count[d][SEL_CNT_RETRANSMIT], sel_count[d][SEL_CNT_RETRAIN],
        sel_count[partner][SEL_CNT_RETRAIN], sel_count[d][SEL_CNT_LINK_DOWN],
        sel_count[partner][SEL_CNT_LINK_DOWN]);
    $display("RESULT fec_goodput %s dir %0d FEC_CORRECTED %0d, FEC_UNCORRECTABLE %0d", label, d,
             corrected[d], uncorrectable[d]);
    tb_check(noisy_bits[d] >= FEC_MIN_BIT_ERRORS, $sformatf(
             "dir %0d: %0d bit errors in the window, at least %0d expected",
             d,
             noisy_bits[d],
             FEC_MIN_BIT_ERRORS
             ));
    if (!fec_on) continue;

    tb_check(ratio >= FEC_GOODPUT_TARGET, $sformatf(
             "dir %0d: goodput %0.4f with FEC, below %0.2f", d, ratio, FEC_GOODPUT_TARGET));
    tb_check(sel_count[d][SEL_CNT_RETRAIN] == 0 && sel_count[d][SEL_CNT_LINK_DOWN] == 0, $sformatf(
             "die %0d: RETRAIN %0d and LINK_DOWN %0d with FEC at %g per bit",
             d,
             sel_count[d][SEL_CNT_RETRAIN],
             sel_count[d][SEL_CNT_LINK_DOWN],
             fec_bit_error_rate
             ));
    tb_check(corrected[d] > 0, $sformatf(
             "dir %0d: no codeword corrected under %0d bit errors", d, noisy_bits[d]));
  end

  if (fec_on) fec_check_status(1'b1, "after the run with errors");
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_LINK_STATUS, data);
    $display("RESULT fec_goodput %s die %0d LINK_STATUS %h, RETRAIN_CAUSE %0d", label, d, data,
             data[11:8]);
  end
endtask

// ==========================================================================
// Training, idle and moves under random bit errors
// ==========================================================================
// Idle entries and exits of each transmitter, seen at its lane outputs
int unsigned fec_idle_entries[2];
int unsigned fec_idle_exits[2];
bit fec_idle_prev[2];

// Started by the test that uses it, so that no other test gains a static
// process and every test keeps the random seeds of its own processes
task automatic fec_idle_watch();
  bit idle;
  forever begin
    @(negedge clk);
    for (int d = 0; d < 2; d++) begin
      idle = ((d == 0) ? a_phy_tx_elec_idle : b_phy_tx_elec_idle) === '1;
      if (idle && !fec_idle_prev[d]) fec_idle_entries[d]++;
      if (!idle && fec_idle_prev[d]) fec_idle_exits[d]++;
      fec_idle_prev[d] = idle;
    end
  end
endtask

// Waits for both transmitters to idle, then wakes the link with one item
// from die `from`
task automatic fec_idle_round(input int round, input int from, output bit ok);
  longint start;
  start = g_cycle;
  while (!(fec_idle_prev[0] && fec_idle_prev[1]) && g_cycle - start < FEC_IDLE_LIMIT) begin
    @(posedge clk);
  end
  ok = fec_idle_prev[0] && fec_idle_prev[1];
  tb_check(ok, $sformatf(
           "round %0d: both directions not idle within %0d cycles", round, FEC_IDLE_LIMIT));
  if (!ok) return;
  wait_cycles(4 * PM_MIN_HOLD);
  idle_push_one(from, $urandom_range(3));
  start = g_cycle;
  while (fec_idle_prev[from] && g_cycle - start < FEC_IDLE_LIMIT) @(posedge clk);
  ok = !fec_idle_prev[from];
  tb_check(ok, $sformatf("round %0d: die %0d did not leave idle for its traffic", round, from));
  start = g_cycle;
  while (env.busy() && g_cycle - start < FEC_IDLE_LIMIT) @(posedge clk);
  tb_check(
      !env.busy(), $sformatf(
      "round %0d: traffic from die %0d not delivered within %0d cycles", round, from, FEC_IDLE_LIMIT
      ));
endtask

// Bit errors on every lane from reset, with FEC requested before training.
// Lane 3 of direction A to B gets the eye of the drift retrain test, so a
// later drift forces it to move.
task automatic test_fec_training();
  longint                 released     [            2];
  longint                 trained      [            2];
  int unsigned            entries      [            2];
  int unsigned            exits        [            2];
  int unsigned            falls        [            2];
  int                     moves        [NUM_PHY_LANES];
  int                     fails        [NUM_PHY_LANES];
  phy_mask_t              good         [            2];
  longint unsigned        corrected    [            2];
  longint unsigned        uncorrectable[            2];
  logic            [31:0] data;
  longint                 start;
  bit                     ok;
  fork
    fec_idle_watch();
  join_none
  fec_read_plusargs();
  goodput_seeds();
  wait_configured();
  fec_set_errors(fec_bit_error_rate, goodput_error_seed);
  u_channel.set_eye(0, FEC_DRIFT_LANE, 30, 40);
  good = '{default: '1};
  fec_request_at_reset(1'b1);

  // Reset to active
  for (int d = 0; d < 2; d++) begin
    released[d] = -1;
    trained[d]  = -1;
  end
  start = g_cycle;
  while ((trained[0] < 0 || trained[1] < 0) && g_cycle - start < 3 * FEC_TRAIN_TARGET) begin
    @(negedge clk);
    for (int d = 0; d < 2; d++) begin
      if (released[d] < 0 && env.st[d].rst_pre) released[d] = g_cycle;
      if (trained[d] < 0 && env.st[d].link_up) trained[d] = g_cycle;
    end
  end
  for (int d = 0; d < 2; d++) begin
    $display(
        "RESULT fec_training die %0d %0d cycles from reset to active, bit error rate %g (target %0d)",
        d, trained[d] - released[d], fec_bit_error_rate, FEC_TRAIN_TARGET);
    tb_check(trained[d] >= 0 && trained[d] - released[d] <= FEC_TRAIN_TARGET, $sformatf(
             "die %0d: active %0d cycles after reset, target %0d",
             d,
             trained[d] - released[d],
             FEC_TRAIN_TARGET
             ));
  end
  wait_link_up();
  env.watch_stall = 1'b1;
  fec_check_status(1'b1, "after link-up");
  check_lane_maps(good);
  for (int d = 0; d < 2; d++) begin
    read_reg(d, LINK_REG_TRAIN_FAIL, data);
    $display("RESULT fec_training die %0d TRAIN_FAIL %0d, bit errors on the wire %0d", d, data,
             u_channel.bit_errors[1-d]);
    link_clear_counters(d);
    move_read(d, moves, fails);
    falls[d] = env.st[d].link_falls;
  end
  fec_windows_start();

  // Idle entries and exits
  for (int d = 0; d < 2; d++) begin
    entries[d] = fec_idle_entries[d];
    exits[d]   = fec_idle_exits[d];
  end
  for (int round = 0; round < FEC_IDLE_ROUNDS; round++) begin
    fec_idle_round(round, round % 2, ok);
    if (!ok) break;
  end
  for (int d = 0; d < 2; d++) begin
    entries[d] = fec_idle_entries[d] - entries[d];
    exits[d]   = fec_idle_exits[d] - exits[d];
    read_reg(d, IDLE_COUNTER_ADDR[IDLE_CNT_EXIT_FAILS], data);
    $display("RESULT fec_idle die %0d %0d entries and %0d exits at the lanes, %0d failed exits", d,
             entries[d], exits[d], data);
    tb_check(entries[d] >= FEC_IDLE_ROUNDS / 2 && exits[d] >= FEC_IDLE_ROUNDS / 2, $sformatf(
             "die %0d: %0d idle entries and %0d exits in %0d rounds",
             d,
             entries[d],
             exits[d],
             FEC_IDLE_ROUNDS
             ));
    tb_check(data == 0, $sformatf("die %0d: %0d failed idle exits with FEC", d, data));
  end

  // Eye-copy move under traffic
  move_clear();
  move_watch = 1'b1;
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(2_000);
      u_channel.set_drift(0, FEC_DRIFT_LANE, FEC_DRIFT_PERIOD, 1);
      start = g_cycle;
      while (move_down[0][FEC_DRIFT_LANE] == 0 && env.st[1].link_up &&
             g_cycle - start < FEC_DRIFT_LIMIT) begin
        @(posedge clk);
      end
      u_channel.set_drift(0, FEC_DRIFT_LANE, 0, 0);
      $display("RESULT fec_move lane %0d moved %0d cycles after the drift started (%0d moves)",
               FEC_DRIFT_LANE, g_cycle - start, move_down[0][FEC_DRIFT_LANE]);
      tb_check(move_down[0][FEC_DRIFT_LANE] == 1, $sformatf(
               "lane %0d did not move with its eye drifting to the range end", FEC_DRIFT_LANE));
      wait_cycles(4_000);
      gen_stop = 1'b1;
    end
  join
  move_watch = 1'b0;
  move_read(1, moves, fails);
  tb_check(moves[FEC_DRIFT_LANE] == 1 && fails[FEC_DRIFT_LANE] == 0, $sformatf(
           "die 1 lane %0d: LANE_MOVE reads %0d moves and %0d failed",
           FEC_DRIFT_LANE,
           moves[FEC_DRIFT_LANE],
           fails[FEC_DRIFT_LANE]
           ));

  // Link kept throughout, with the errors still on
  fec_check_status(1'b1, "after the idle rounds and the move");
  for (int d = 0; d < 2; d++) begin
    tb_check(env.st[d].link_falls == falls[d], $sformatf(
             "die %0d: o_link_up fell %0d times after training", d, env.st[d].link_falls - falls[d]
             ));
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d after training", d, data));
    read_reg(d, REG_CRC_ERR, data);
    $display("RESULT fec_training die %0d CRC_ERR %0d after training", d, data);
  end

  // Counters of the whole run after training
  fec_set_errors(0.0, 0);
  fec_windows_check("fec_training", corrected, uncorrectable);
  for (int dir = 0; dir < 2; dir++) begin
    tb_check(corrected[dir] > 0, $sformatf("dir %0d: no codeword corrected after training", dir));
  end
endtask
