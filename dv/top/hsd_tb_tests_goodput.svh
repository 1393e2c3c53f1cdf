// ============================================================================
// hsd_tb_tests_goodput.svh : goodput under flit errors against an error-free run
// ============================================================================

// --------------------------------------------------------------------------
// Limits and generators
// --------------------------------------------------------------------------
localparam real GOODPUT_TARGET = 0.95;

// Errors that each direction must see in the window, unless +MIN_ERRORS
// sets another count for a shorter window
localparam int GOODPUT_MIN_ERRORS = 100;
localparam int GOODPUT_WARMUP_CYCLES = 5_000;

// Traffic goes on after the window, so that every generator of the run with
// errors still finds recorded items when its window closes. The split of the
// link between the generators differs between the runs by a few hundred
// items over the window.
localparam int GOODPUT_TAIL_CYCLES = 25_000;

// Per die: AXI, stream and one generator per message class
localparam int GOODPUT_PER_DIE = 6;
localparam int GOODPUT_AXI_DEPTH = 8;
localparam int GOODPUT_STREAM_DEPTH = 3;
localparam int GOODPUT_MSG_DEPTH = 8;

typedef struct {
  longint unsigned bytes;
  longint unsigned flits;
  longint unsigned errors;
  longint unsigned replays;
} goodput_count_t;

int unsigned goodput_traffic_seed;
longint unsigned goodput_error_seed;

// Items of the error-free run, offered again in the same order
hsd_tb_axi_txn goodput_axi_items[2][$];
hsd_tb_st_frame goodput_frames[2][$];
logic [511:0] goodput_messages[2][4][$];
longint unsigned goodput_replayed;
longint unsigned goodput_fresh;
int unsigned goodput_spare;
bit goodput_window_open;

// Seeds from the plusargs, or drawn from the test seed
function automatic void goodput_seeds();
  int unsigned value;
  goodput_traffic_seed = $urandom;
  goodput_error_seed   = {$urandom, $urandom};
  if ($value$plusargs("TRAFFIC_SEED=%d", value)) goodput_traffic_seed = value;
  if ($value$plusargs("ERROR_SEED=%d", value)) goodput_error_seed = 64'(value);
  tb_note($sformatf("traffic seed %0d, error seed %0d", goodput_traffic_seed, goodput_error_seed));
endfunction

function automatic int unsigned goodput_generator_seed(input int generator);
  logic [63:0] hash;
  hash = mix64({32'(goodput_traffic_seed), 32'(generator)});
  return hash[31:0];
endfunction

// An item that the run with errors makes anew while the window is open
// would offer other traffic than the error-free run.
function automatic void goodput_made(input int run);
  if (run == 1 && goodput_window_open) goodput_fresh++;
endfunction

function automatic int unsigned goodput_fewest_spare();
  int unsigned fewest;
  fewest = goodput_axi_items[0].size();
  for (int d = 0; d < 2; d++) begin
    if (goodput_axi_items[d].size() < fewest) fewest = goodput_axi_items[d].size();
    if (goodput_frames[d].size() < fewest) fewest = goodput_frames[d].size();
    for (int c = 0; c < 4; c++) begin
      if (goodput_messages[d][c].size() < fewest) fewest = goodput_messages[d][c].size();
    end
  end
  return fewest;
endfunction

// --------------------------------------------------------------------------
// Saturating generators
// --------------------------------------------------------------------------
// The error-free run draws its items on a seeded stream per generator, and
// the run with errors offers copies of them. The copy is taken in the cycle
// of the push, before the agent marks the item, and the fields drawn by
// push() are put back, so the second run does not depend on the random
// stability of the simulator.
task automatic goodput_axi_gen(input int run, input int d);
  hsd_tb_axi_txn t;
  hsd_tb_axi_txn copy;
  bit            w_first;
  int unsigned   aw_delay;
  int unsigned   w_delay;
  process::self().srandom(goodput_generator_seed(GOODPUT_PER_DIE * d));
  while (!gen_stop) begin
    if (env.master[d].queued() >= GOODPUT_AXI_DEPTH) begin
      @(posedge clk);
      continue;
    end
    if (run == 1 && goodput_axi_items[d].size() > 0) begin
      t        = goodput_axi_items[d].pop_front();
      w_first  = t.w_first;
      aw_delay = t.aw_delay;
      w_delay  = t.w_delay;
      env.master[d].push(t);
      t.w_first  = w_first;
      t.aw_delay = aw_delay;
      t.w_delay  = w_delay;
      goodput_replayed++;
      continue;
    end
    t = env.master[d].make();
    env.master[d].push(t);
    goodput_made(run);
    if (run == 0) begin
      copy = new t;
      goodput_axi_items[d].push_back(copy);
    end
  end
endtask

task automatic goodput_stream_gen(input int run, input int d);
  hsd_tb_st_frame f;
  hsd_tb_st_frame copy;
  process::self().srandom(goodput_generator_seed(GOODPUT_PER_DIE * d + 1));
  while (!gen_stop) begin
    if (env.stream[d].queued() >= GOODPUT_STREAM_DEPTH) begin
      @(posedge clk);
      continue;
    end
    if (run == 1 && goodput_frames[d].size() > 0) begin
      env.stream[d].push(goodput_frames[d].pop_front());
      goodput_replayed++;
      continue;
    end
    f = env.stream[d].make();
    env.stream[d].push(f);
    goodput_made(run);
    if (run == 0) begin
      copy = new f;
      goodput_frames[d].push_back(copy);
    end
  end
endtask

task automatic goodput_msg_gen(input int run, input int d, input int c);
  process::self().srandom(goodput_generator_seed(GOODPUT_PER_DIE * d + 2 + c));
  while (!gen_stop) begin
    if (env.msg[d].tx_q[c].size() >= GOODPUT_MSG_DEPTH) begin
      @(posedge clk);
      continue;
    end
    env.msg[d].push(2'(c));
    if (run == 1 && goodput_messages[d][c].size() > 0) begin
      env.msg[d].tx_q[c][$].data = goodput_messages[d][c].pop_front();
      goodput_replayed++;
      continue;
    end
    goodput_made(run);
    if (run == 0) goodput_messages[d][c].push_back(env.msg[d].tx_q[c][$].data);
  end
endtask

task automatic goodput_die_traffic(input int run, input int d);
  fork
    goodput_axi_gen(run, d);
    goodput_stream_gen(run, d);
    goodput_msg_gen(run, d, 0);
    goodput_msg_gen(run, d, 1);
    goodput_msg_gen(run, d, 2);
    goodput_msg_gen(run, d, 3);
  join
endtask

// --------------------------------------------------------------------------
// One run: warm-up, measurement window and drain
// --------------------------------------------------------------------------
function automatic goodput_count_t goodput_sample(input int d);
  goodput_count_t count;
  count.bytes   = user_bytes(d);
  count.flits   = u_channel.mon_flits[d];
  count.errors  = u_channel.mon_corrupted[d];
  count.replays = u_channel.mon_replays[d];
  return count;
endfunction

// The window opens at the same cycle after the traffic starts in both runs,
// and errors are injected only inside it. The register counters are cleared
// at the start and cover the window and the drain.
task automatic goodput_run(input int run, input real rate, output goodput_count_t window[2]);
  longint         start;
  goodput_count_t opening[2];
  goodput_count_t closing[2];
  gen_stop = 1'b0;
  start    = g_cycle;
  fork
    goodput_die_traffic(run, 0);
    goodput_die_traffic(run, 1);
    begin
      sel_counters_start();
      while (g_cycle < start + GOODPUT_WARMUP_CYCLES) @(posedge clk);
      for (int d = 0; d < 2; d++) opening[d] = goodput_sample(d);
      goodput_window_open = 1'b1;
      if (rate > 0.0) begin
        for (int d = 0; d < 2; d++) begin
          u_channel.set_error_seed(d, mix64(goodput_error_seed ^ 64'(d)));
          u_channel.set_flit_error_rate(d, rate);
        end
      end
      wait_cycles(cfg.measure_cycles);
      for (int d = 0; d < 2; d++) u_channel.set_flit_error_rate(d, 0.0);
      for (int d = 0; d < 2; d++) closing[d] = goodput_sample(d);
      goodput_window_open = 1'b0;
      if (run == 1) goodput_spare = goodput_fewest_spare();
      wait_cycles(GOODPUT_TAIL_CYCLES);
      gen_stop = 1'b1;
    end
  join
  sel_wait_quiet();

  for (int d = 0; d < 2; d++) begin
    window[d].bytes   = closing[d].bytes - opening[d].bytes;
    window[d].flits   = closing[d].flits - opening[d].flits;
    window[d].errors  = closing[d].errors - opening[d].errors;
    window[d].replays = closing[d].replays - opening[d].replays;
  end
endtask

// ============================================================================
// Goodput at the flit error rate of +FLIT_ERROR_RATE in the mode set by +SEL_OFF
// ============================================================================
// The error-free run and the run with errors offer the same traffic, so the
// ratio of the bytes that they deliver in the window gives the cost of the
// errors alone. Counts of direction d are taken from die d as transmitter
// (REPLAY, RETRANSMIT) and from the partner as receiver (CRC_ERR, FALLBACK).
task automatic test_goodput(input string label);
  goodput_count_t clean      [2];
  goodput_count_t noisy      [2];
  real            ratio;
  real            lost_flits;
  int             partner;
  int             min_errors;
  saturate();
  cfg.max_len = 63;
  goodput_seeds();
  min_errors = GOODPUT_MIN_ERRORS;
  if ($value$plusargs("MIN_ERRORS=%d", min_errors)) begin
    tb_note($sformatf("at least %0d errors per direction", min_errors));
  end
  wait_link_up();
  env.watch_stall = 1'b1;
  sel_check_mode("after link-up");

  // Error-free reference
  goodput_run(0, 0.0, clean);
  sel_counters_read();
  for (int d = 0; d < 2; d++) begin
    tb_check(clean[d].errors == 0 && sel_count[1-d][SEL_CNT_CRC_ERR] == 0, $sformatf(
             "dir %0d: %0d flits hit and %0d CRC errors in the error-free run",
             d,
             clean[d].errors,
             sel_count[1-d][SEL_CNT_CRC_ERR]
             ));
  end

  // Same traffic with errors
  goodput_run(1, cfg.flit_error_rate, noisy);
  sel_counters_check({"goodput_", label}, 1'b0);
  tb_note($sformatf(
          "%0d items of the error-free run offered again, at least %0d left per generator at the window's end",
          goodput_replayed,
          goodput_spare
          ));
  tb_check(goodput_replayed > 0 && goodput_fresh == 0, $sformatf(
           "%0d items offered again, %0d made anew in the window of the run with errors",
           goodput_replayed,
           goodput_fresh
           ));

  for (int d = 0; d < 2; d++) begin
    partner    = 1 - d;
    ratio      = real'(noisy[d].bytes) / real'((clean[d].bytes > 0) ? clean[d].bytes : 1);
    lost_flits = (1.0 - ratio) * real'(clean[d].flits);
    $display(
        "RESULT goodput %s dir %0d %0.4f of the error-free run (%0d and %0d bytes in %0d cycles, flit error rate %g, target %0.2f)",
        label, d, ratio, noisy[d].bytes, clean[d].bytes, cfg.measure_cycles, cfg.flit_error_rate,
        GOODPUT_TARGET);
    $display(
        "RESULT goodput %s dir %0d %0.2f%% lost, %0.2f flits per error (%0.1f of %0d flit times), %0d errors (CRC_ERR %0d), REPLAY %0d, RETRANSMIT %0d, FALLBACK %0d, wire replays %0d",
        label, d, 100.0 * (1.0 - ratio),
        lost_flits / real'((noisy[d].errors > 0) ? noisy[d].errors : 1), lost_flits, clean[d].flits,
        noisy[d].errors, sel_count[partner][SEL_CNT_CRC_ERR], sel_count[d][SEL_CNT_REPLAY],
        sel_count[d][SEL_CNT_RETRANSMIT], sel_count[partner][SEL_CNT_FALLBACK], noisy[d].replays);
    tb_check(ratio >= GOODPUT_TARGET, $sformatf(
             "dir %0d: %s goodput %0.4f below %0.2f", d, label, ratio, GOODPUT_TARGET));
    tb_check(noisy[d].errors >= longint'(min_errors), $sformatf(
             "dir %0d: %0d flit errors in the window, at least %0d needed",
             d,
             noisy[d].errors,
             min_errors
             ));
    tb_check(sel_count[partner][SEL_CNT_CRC_ERR] > 0, $sformatf(
             "die %0d: no CRC error counted under injected errors", partner));
    tb_check(sel_count[d][SEL_CNT_RETRAIN] == 0, $sformatf(
             "die %0d: %0d retrains at a flit error rate of %g",
             d,
             sel_count[d][SEL_CNT_RETRAIN],
             cfg.flit_error_rate
             ));

    // Recovery of the mode in effect
    if (sel_mode_expected()) begin
      tb_check(sel_count[d][SEL_CNT_RETRANSMIT] > 0 && sel_count[partner][SEL_CNT_SEL_NAK_SENT] > 0,
               $sformatf(
               "dir %0d: RETRANSMIT %0d and partner SEL_NAK_SENT %0d in selective mode under errors",
               d,
               sel_count[d][SEL_CNT_RETRANSMIT],
               sel_count[partner][SEL_CNT_SEL_NAK_SENT]
               ));
    end else begin
      tb_check(sel_count[d][SEL_CNT_REPLAY] > 0, $sformatf(
               "die %0d: no replay in go-back-N mode under errors", d));
      tb_check(
          sel_count[d][SEL_CNT_RETRANSMIT] == 0 && sel_count[d][SEL_CNT_FALLBACK] == 0 &&
              sel_count[d][SEL_CNT_SEL_NAK_SENT] == 0,
          $sformatf("die %0d: selective recovery counted in go-back-N mode", d));
      tb_check(
          u_channel.mon_sel_naks[d] == 0, $sformatf(
          "dir %0d: %0d selective NAKs on the wire in go-back-N mode", d, u_channel.mon_sel_naks[d]
          ));
    end
  end
endtask
