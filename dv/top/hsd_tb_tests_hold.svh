// ============================================================================
// hsd_tb_tests_hold.svh : HOLD for eye-copy moves in idle
// ============================================================================

// --------------------------------------------------------------------------
// Registers and limits
// --------------------------------------------------------------------------
localparam int HOLD_STATUS_OWN = 20;
localparam int HOLD_STATUS_PARTNER = 21;

// A clean partner flit reaches the power unit of its receiver within this
// many cycles of its end on the wire: lane delay, receive pipeline and the
// o_partner_hold register.
localparam int HOLD_PIPE = 64;

// The hold bit of a flit that ends on the wire at cycle t was taken from
// o_move_hold between these many cycles before t and t
localparam int HOLD_OWN_BEFORE = 16;
localparam int HOLD_OWN_AFTER = 48;
localparam int HOLD_OWN_FLITS = 4;

// Flits of each direction kept for the checks at entries and register reads
localparam int HOLD_HISTORY = 4_096;

// Exit causes are predicted only this long after the last traffic, because
// a credit return or an ack can follow its data by far more than the flight
localparam int HOLD_TRAFFIC_QUIET = 8_192;

// Eyes 54 codes wide whose near edge starts 7 or 8 codes from its range end,
// so that the first lanes fall due after two codes of drift and the rest one
// code later
localparam int HOLD_EYE_WIDTH = 54;
localparam int HOLD_EDGE_START = 7;
localparam int HOLD_EDGE_SPREAD = 1;

// Runs: every lane toward one end, half toward each, and a sweep of the stay
// time with the lanes falling due one at a time
localparam int HOLD_ONE_END = 0;
localparam int HOLD_BOTH_ENDS = 1;
localparam int HOLD_AT_ENTRY = 2;

// In the sweep each transmitter decides to enter about when the partner's
// receiver ends its first tracking update after the catch-up, which is where
// a lane that falls due there raises a hold during the entry. The catch-up
// ends about 366 cycles after the exit marker, before the shortest stay of
// 1,024 cycles, so the entry meets the next update one period later. An
// entry that stops that update before its walks are done drops its
// measurements, so the stay starts 360 cycles into the update to keep the
// tracking of every round.
localparam int HOLD_UPDATE_PERIOD = 4_096;
localparam int HOLD_STAY_FIRST = HOLD_UPDATE_PERIOD + 360;
localparam int HOLD_STAY_STEP = 5;
localparam int HOLD_STAY_COUNT = 13;
localparam int HOLD_SPREAD_WIDE = 17;

// A short refresh interval in the sweep, so that most lanes fall due in the
// update that the entry meets rather than in the catch-up after the wake
localparam int HOLD_SWEEP_REFRESH = 1_000;

// Sparse traffic between long quiet stretches
localparam int HOLD_GAP_MIN = 30_000;
localparam int HOLD_GAP_MAX = 50_000;

// Residency windows of the budget
localparam int HOLD_WINDOW = 100_000;

// --------------------------------------------------------------------------
// Observer state
// --------------------------------------------------------------------------
typedef struct {
  longint cycle;
  bit     hold;
} hold_flit_t;

// Every flit of each direction (the sender's own HOLD) and its clean flits
// (the receiver's partner HOLD), each with the value before the oldest kept
hold_flit_t hold_sent[2][$];
hold_flit_t hold_clean[2][$];
bit hold_sent_before[2];
bit hold_clean_before[2];
longint unsigned hold_flits_seen[2];
longint unsigned hold_entries_seen[2];
longint unsigned hold_exits_seen[2];
bit hold_link_prev[2];

// Per transmitter: a partner hold seen since its IDLE flits, and an exit
// waiting for its first flit, which shows whether its own HOLD was set
bit hold_window[2];
bit hold_evidence[2];
bit hold_exit_open[2];
bit hold_exit_refresh[2];
bit hold_exit_other[2];
bit hold_exit_counted[2];
int hold_exits_unseen[2];
longint hold_entry_at[2];
longint hold_traffic_at;

// Exit causes predicted for the tests to read back, and what was seen
bit hold_predict;
int hold_expect_cause[2][$];
int hold_expect_alt[2][$];
int hold_exits_by_hold[2];
int hold_exits_checked[2];
int hold_status_checked[2];

function automatic void hold_init();
  hold_traffic_at = -1;
  for (int d = 0; d < 2; d++) begin
    hold_sent[d].delete();
    hold_clean[d].delete();
    hold_sent_before[d]    = 1'b0;
    hold_clean_before[d]   = 1'b0;
    hold_flits_seen[d]     = u_channel.mon_flits[d];
    hold_entries_seen[d]   = u_channel.mon_entries[d];
    hold_exits_seen[d]     = u_channel.mon_exits[d];
    hold_link_prev[d]      = 1'b0;
    hold_window[d]         = 1'b0;
    hold_evidence[d]       = 1'b0;
    hold_exit_open[d]      = 1'b0;
    hold_entry_at[d]       = -1;
    hold_exits_by_hold[d]  = 0;
    hold_exits_unseen[d]   = 0;
    hold_exits_checked[d]  = 0;
    hold_status_checked[d] = 0;
    hold_expect_cause[d].delete();
    hold_expect_alt[d].delete();
  end
endfunction

// --------------------------------------------------------------------------
// Flit history
// --------------------------------------------------------------------------
// Kind 0 is every flit of a direction, kind 1 its clean flits
localparam int HOLD_SENT = 0;
localparam int HOLD_CLEAN = 1;

function automatic void hold_push(input int dir, input int kind, input bit hold);
  hold_flit_t flit;
  flit.cycle = g_cycle;
  flit.hold  = hold;
  if (kind == HOLD_SENT) begin
    while (hold_sent[dir].size() > 0 && hold_sent[dir][0].cycle < g_cycle - HOLD_HISTORY) begin
      hold_sent_before[dir] = hold_sent[dir][0].hold;
      void'(hold_sent[dir].pop_front());
    end
    hold_sent[dir].push_back(flit);
  end else begin
    while (hold_clean[dir].size() > 0 && hold_clean[dir][0].cycle < g_cycle - HOLD_HISTORY) begin
      hold_clean_before[dir] = hold_clean[dir][0].hold;
      void'(hold_clean[dir].pop_front());
    end
    hold_clean[dir].push_back(flit);
  end
endfunction

function automatic int hold_count(input int dir, input int kind);
  return (kind == HOLD_SENT) ? hold_sent[dir].size() : hold_clean[dir].size();
endfunction

function automatic hold_flit_t hold_entry(input int dir, input int kind, input int i);
  return (kind == HOLD_SENT) ? hold_sent[dir][i] : hold_clean[dir][i];
endfunction

// Hold bit of the last flit that ended by cycle limit
function automatic bit hold_value_at(input int dir, input int kind, input longint limit);
  bit value;
  value = (kind == HOLD_SENT) ? hold_sent_before[dir] : hold_clean_before[dir];
  for (int i = 0; i < hold_count(dir, kind); i++) begin
    if (hold_entry(dir, kind, i).cycle > limit) break;
    value = hold_entry(dir, kind, i).hold;
  end
  return value;
endfunction

function automatic bit hold_last(input int dir, input int kind);
  if (hold_count(dir, kind) == 0)
    return (kind == HOLD_SENT) ? hold_sent_before[dir] : hold_clean_before[dir];
  return hold_entry(dir, kind, hold_count(dir, kind) - 1).hold;
endfunction

// Any flit that ended in the cycles from first to last with the hold bit
function automatic bit hold_any(input int dir, input int kind, input longint first,
                                input longint last);
  for (int i = 0; i < hold_count(dir, kind); i++) begin
    hold_flit_t flit;
    flit = hold_entry(dir, kind, i);
    if (flit.cycle >= first && flit.cycle <= last && flit.hold) return 1'b1;
  end
  return 1'b0;
endfunction

// Every flit that ended from first to last holds the value, and there are
// at least count of them
function automatic bit hold_steady(input int dir, input int kind, input longint first,
                                   input longint last, input bit value, input int count);
  int seen;
  seen = 0;
  for (int i = 0; i < hold_count(dir, kind); i++) begin
    hold_flit_t flit;
    flit = hold_entry(dir, kind, i);
    if (flit.cycle < first || flit.cycle > last) continue;
    if (flit.hold != value) return 1'b0;
    seen++;
  end
  return seen >= count;
endfunction

// Leaving the active state clears both receivers' partner HOLD, and the due
// flags that make the own HOLD
function automatic void hold_forget();
  for (int d = 0; d < 2; d++) begin
    hold_sent[d].delete();
    hold_clean[d].delete();
    hold_sent_before[d]  = 1'b0;
    hold_clean_before[d] = 1'b0;
    hold_window[d]       = 1'b0;
    hold_evidence[d]     = 1'b0;
    hold_exit_open[d]    = 1'b0;
  end
endfunction

// --------------------------------------------------------------------------
// Entries and exits
// --------------------------------------------------------------------------
// At an entry of transmitter d, starting on the wire at cycle start: its own
// flits and the partner's clean flits that the decision could see kept hold
// clear for the entry time before it.
function automatic void hold_entry_check(input int d, input longint start);
  int     other;
  longint first;
  other = 1 - d;
  first = start - idle_entry_time[d];
  if (idle_entry_time[d] >= 2 * HOLD_OWN_AFTER + HOLD_OWN_BEFORE) begin
    tb_check(!hold_any(d, HOLD_SENT, first + HOLD_OWN_AFTER, start - HOLD_OWN_AFTER), $sformatf(
             "die %0d: IDLE flit with its own hold bit set in the %0d cycles before it",
             d,
             idle_entry_time[d]
             ));
  end
  if (idle_entry_time[d] >= 2 * HOLD_PIPE) begin
    tb_check(!hold_value_at(other, HOLD_CLEAN, first + HOLD_PIPE) && !hold_any(
             other, HOLD_CLEAN, first + HOLD_PIPE, start - HOLD_PIPE), $sformatf(
             "die %0d: IDLE flit with the partner's hold set in the %0d cycles before it",
             d,
             idle_entry_time[d]
             ));
  end
  hold_window[d]   = 1'b1;
  hold_entry_at[d] = start;
  hold_evidence[d] = hold_any(other, HOLD_CLEAN, start - HOLD_PIPE, g_cycle);
endfunction

function automatic void hold_exit_seen(input int d);
  if (!hold_window[d]) return;
  hold_window[d] = 1'b0;
  hold_exit_open[d] = 1'b1;
  hold_exit_refresh[d] = idle_refresh_length(d);
  hold_exit_counted[d] = idle_refresh_alone(d);
  hold_exit_other[d] = idle_other_cause[d] ||
      (hold_traffic_at >= 0 && hold_traffic_at >= hold_entry_at[d] - HOLD_TRAFFIC_QUIET);
endfunction

// With no traffic and no error, an exit before the refresh interval can only
// be by HOLD. The first flit after the exit shows the own HOLD unless a move
// cut by the partner's entry has cleared it meanwhile, so an exit with no
// hold seen is still one by HOLD, and is counted apart. The lowest cause that
// holds is recorded, so a refresh exit with a hold pending may read either,
// and a refresh is counted only when no other cause holds.
function automatic void hold_exit_resolve(input int d, input bit own);
  bit refresh;
  bit hold;
  hold_exit_open[d] = 1'b0;
  hold = hold_evidence[d] || own;
  refresh = hold_exit_refresh[d];
  if (own && refresh && hold_exit_counted[d]) idle_refresh_unknown[d]++;
  if (hold_exit_other[d]) return;
  if (!refresh) hold_exits_by_hold[d]++;
  if (!hold && !refresh) hold_exits_unseen[d]++;
  if (!hold_predict) return;
  hold_expect_cause[d].push_back(refresh ? PX_REFRESH : PX_HOLD);
  hold_expect_alt[d].push_back(hold ? PX_HOLD : PX_REFRESH);
endfunction

// --------------------------------------------------------------------------
// Per cycle, from the idle observer
// --------------------------------------------------------------------------
// Direction dir carries the own HOLD of die dir and, in its clean flits, the
// partner HOLD of die 1 - dir. Either keeps that transmitter awake, and a
// hold that ends starts its entry count again, so both count as activity.
function automatic void hold_flit(input int dir);
  flit_hdr_t hdr;
  bit        clean;
  bit        was_own;
  bit        was_partner;
  int        other;
  other       = 1 - dir;
  hdr         = flit_hdr_t'(u_channel.mon_last_flit[dir][8*240+:32]);
  clean       = !u_channel.mon_last_hit[dir] && u_channel.map_lanes_good(dir);
  was_own     = hold_last(dir, HOLD_SENT);
  was_partner = hold_last(dir, HOLD_CLEAN);

  if (hdr.is_data) hold_traffic_at = g_cycle;
  hold_push(dir, HOLD_SENT, hdr.hold);
  if (hdr.hold || was_own) idle_last_activity[dir] = g_cycle;
  if (hold_exit_open[dir] && !hdr.idle) hold_exit_resolve(dir, hdr.hold);

  if (!clean) return;
  hold_push(dir, HOLD_CLEAN, hdr.hold);
  if (hdr.hold || was_partner) idle_last_activity[other] = g_cycle;
  if (hdr.hold && hold_window[other]) begin
    hold_evidence[other] = 1'b1;
    idle_note_cause(other);
  end
endfunction

function automatic void hold_step(input int dir);
  bit up;
  up = env.st[0].link_up && env.st[1].link_up;
  if (!up && hold_link_prev[dir]) hold_forget();
  hold_link_prev[dir] = up;
  if (idle_ingress(dir) || idle_delivery(dir)) hold_traffic_at = g_cycle;
  if (u_channel.mon_flits[dir] != hold_flits_seen[dir]) begin
    hold_flits_seen[dir] = u_channel.mon_flits[dir];
    hold_flit(dir);
  end
  if (u_channel.mon_entries[dir] != hold_entries_seen[dir]) begin
    hold_entries_seen[dir] = u_channel.mon_entries[dir];
    hold_entry_check(dir, u_channel.mon_entry_start[dir] + idle_offset);
  end
  if (u_channel.mon_exits[dir] != hold_exits_seen[dir]) begin
    hold_exits_seen[dir] = u_channel.mon_exits[dir];
    hold_exit_seen(dir);
  end
endfunction

// --------------------------------------------------------------------------
// Register reads
// --------------------------------------------------------------------------
// PM_STATUS of die d after an exit: the cause predicted for it, and both
// hold bits where the flits around the read settle them
task automatic hold_check_status(input int d);
  logic   [31:0] data;
  longint        read_at;
  int            cause;
  int            expected;
  int            alt;
  int            other;
  bit            partner;
  other    = 1 - d;
  expected = hold_expect_cause[d].pop_front();
  alt      = hold_expect_alt[d].pop_front();
  read_reg(d, IDLE_REG_STATUS, data);
  read_at = g_cycle;
  cause   = int'(data[IDLE_STATUS_CAUSE_LSB+:3]);
  hold_exits_checked[d]++;
  tb_check(cause == expected || cause == alt, $sformatf(
           "die %0d: PM_STATUS.EXIT_CAUSE reads %0d after an exit, expected %0d%s",
           d,
           cause,
           expected,
           (alt != expected) ? $sformatf(
               " or %0d", alt
           ) : ""
           ));

  // The partner HOLD is the bit of the last clean flit judged before the read
  partner = hold_value_at(other, HOLD_CLEAN, read_at - HOLD_PIPE);
  if (hold_steady(other, HOLD_CLEAN, read_at - HOLD_PIPE, read_at, partner, 0)) begin
    hold_status_checked[d]++;
    tb_check(data[HOLD_STATUS_PARTNER] == partner, $sformatf(
             "die %0d: PM_STATUS.PARTNER_HOLD reads %0b, the partner's clean flits carry %0b",
             d,
             data[HOLD_STATUS_PARTNER],
             partner
             ));
  end

  // The own HOLD shows in the flits that follow the read
  wait_cycles(HOLD_OWN_AFTER);
  for (int value = 0; value < 2; value++) begin
    if (hold_steady(
            d, HOLD_SENT, read_at - HOLD_OWN_BEFORE, read_at + HOLD_OWN_AFTER, value, HOLD_OWN_FLITS
        )) begin
      hold_status_checked[d]++;
      tb_check(data[HOLD_STATUS_OWN] == value, $sformatf(
               "die %0d: PM_STATUS.HOLD reads %0b, its own flits carry %0b",
               d,
               data[HOLD_STATUS_OWN],
               value
               ));
    end
  end
endtask

// --------------------------------------------------------------------------
// Eyes
// --------------------------------------------------------------------------
// The chosen copy of a lane that drifts up has its high edge near code 127,
// and one that drifts down its low edge near code 0. Training takes the copy
// nearest code 64, which for these eyes is the one near the end. The monitor
// offsets are set to zero, because a move is due only when it gains room,
// which for near edges 52 codes apart holds from 5 codes to the end, and an
// offset would widen the span and delay the move toward the end.
bit hold_drift_up[2][NUM_PHY_LANES];

function automatic void hold_place_eyes(input bit both_ends, input bit up, input int spread);
  int half;
  half = (HOLD_EYE_WIDTH - 2) / 2;
  for (int dir = 0; dir < 2; dir++) begin
    int lanes[$];
    for (int l = 0; l < NUM_PHY_LANES; l++) lanes.push_back(l);
    lanes.shuffle();
    foreach (lanes[i]) begin
      int l;
      int edge_start;
      int centre;
      l = lanes[i];
      hold_drift_up[dir][l] = both_ends ? (i < NUM_PHY_LANES / 2) : up;
      edge_start = HOLD_EDGE_START + $urandom_range(spread);
      if (hold_drift_up[dir][l]) centre = NUM_CODES - 1 - edge_start - half - CODES_PER_UI;
      else centre = edge_start + half;
      u_channel.set_mon_offset(dir, l, 0);
      u_channel.set_eye(dir, l, centre, HOLD_EYE_WIDTH);
    end
  end
endfunction

// Distance of the nearer edge of lane l to its range end, for the copy that
// the data code is on, with the data sampler and with the monitor
function automatic void hold_edge_distance(input int dir, input int l, output int data_gap,
                                           output int mon_gap);
  int centre;
  int half;
  int low;
  int high;
  int offset;
  centre = u_channel.eye_centre(dir, l);
  half = (u_channel.copy_width(dir, l, u_channel.data_code_of(dir, l)) - 2) / 2;
  low = centre - half;
  high = centre + half;
  offset = u_channel.mon_offset[dir][l];
  data_gap = (low < NUM_CODES - 1 - high) ? low : NUM_CODES - 1 - high;
  mon_gap  = (low - offset < NUM_CODES - 1 - high + offset) ? low - offset :
      NUM_CODES - 1 - high + offset;
endfunction

// --------------------------------------------------------------------------
// Drift to the range ends on a quiet link
// --------------------------------------------------------------------------
// Every lane of both directions drifts at the specified rate toward one range
// end, or half of them toward each, with the idle timers at their defaults
// and sparse traffic between long quiet stretches. Each lane falls due for an
// eye-copy move early in the run, and HOLD must keep the partner awake for
// the batch, so that no edge reaches its range end and no retrain follows.
// Residency is reported beside its target and not checked, because a window
// that holds a batch of moves stays awake for about 9,000 cycles more.
// Bursts of one to four items between long gaps, which end at once when the
// run is over
task automatic hold_sparse_traffic(input int d);
  while (!gen_stop) begin
    int gap;
    gap = $urandom_range(HOLD_GAP_MAX, HOLD_GAP_MIN);
    for (int c = 0; c < gap && !gen_stop; c++) @(posedge clk);
    if (!gen_stop) repeat ($urandom_range(4, 1)) idle_push_one(d, $urandom_range(3));
  end
endtask

bit hold_running;
bit hold_passed[2][NUM_PHY_LANES];
int hold_worst_code;
int hold_off_centre;
longint unsigned hold_carried;
int hold_worst_data[2];
int hold_worst_mon[2];
longint hold_windows[2][$];

task automatic hold_watch(input longint cycles);
  longint start;
  longint window_start;
  longint window_idle  [2];
  hold_worst_code = 0;
  hold_off_centre = 0;
  hold_carried    = 0;
  for (int dir = 0; dir < 2; dir++) begin
    hold_worst_data[dir] = NUM_CODES;
    hold_worst_mon[dir] = NUM_CODES;
    window_idle[dir] = idle_seen[dir][IDLE_CNT_TX_CYCLES];
    hold_windows[dir].delete();
  end
  start        = g_cycle;
  window_start = g_cycle;
  while (g_cycle - start < cycles) begin
    @(negedge clk);
    if (g_cycle - window_start == HOLD_WINDOW) begin
      for (int dir = 0; dir < 2; dir++) begin
        hold_windows[dir].push_back(idle_seen[dir][IDLE_CNT_TX_CYCLES] - window_idle[dir]);
        window_idle[dir] = idle_seen[dir][IDLE_CNT_TX_CYCLES];
      end
      window_start = g_cycle;
    end
    for (int dir = 0; dir < 2; dir++) begin
      int rx;
      rx = link_rx_die(dir);
      if (!env.st[rx].link_up) continue;

      // Edges against the range ends, whether or not the lane carries words
      if ((g_cycle - start) % 64 == 0) begin
        for (int l = 0; l < NUM_PHY_LANES; l++) begin
          int data_gap;
          int mon_gap;
          if (!hold_passed[rx][l]) continue;
          hold_edge_distance(dir, l, data_gap, mon_gap);
          if (data_gap < hold_worst_data[dir]) hold_worst_data[dir] = data_gap;
          if (mon_gap < hold_worst_mon[dir]) hold_worst_mon[dir] = mon_gap;
        end
      end

      // Data code against the eye centre while the lanes carry words
      if (idle_rx_prev[rx]) continue;
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        int residual;
        if (!hold_passed[rx][l] || !u_channel.tx_on[dir][l]) continue;
        hold_carried++;
        residual = u_channel.eye_residual(dir, l);
        if (residual < 0) residual = -residual;
        if (residual > hold_worst_code) hold_worst_code = residual;
        if (residual > LINK_CODE_TOLERANCE || !u_channel.in_eye(dir, l)) begin
          hold_off_centre++;
          if (hold_off_centre <= 10) begin
            tb_check(1'b0, $sformatf(
                     "%s lane %0d: data code %0d is %0d codes from the eye centre %0d",
                     u_channel.dir_name(
                         dir
                     ),
                     l,
                     u_channel.data_code_of(
                         dir, l
                     ),
                     u_channel.eye_residual(
                         dir, l
                     ),
                     u_channel.eye_centre(
                         dir, l
                     )
                     ));
          end
        end
      end
    end
  end
  hold_running = 1'b0;
endtask

// Stay and refresh interval of die d for its next round in the sweep
task automatic hold_next_stay(input int d, inout int step);
  int stay;
  stay = HOLD_STAY_FIRST + HOLD_STAY_STEP * (step % HOLD_STAY_COUNT);
  step++;
  idle_write(d, IDLE_REG_TIMERS, {16'(stay), 16'(HOLD_SWEEP_REFRESH)});
endtask

task automatic test_idle_hold(input string label, input int mode);
  int                     cycles;
  bit                     up;
  int                     moves      [NUM_PHY_LANES];
  int                     fails      [NUM_PHY_LANES];
  int unsigned            falls      [            2];
  logic            [31:0] data;
  logic            [31:0] idle_count [            2];
  longint                 port_start [            2];
  longint                 start;
  longint                 elapsed;
  longint unsigned        hold_flits [            2];
  longint                 delivered;
  longint unsigned        entries    [            2];
  int                     stay_step  [            2];
  bit                     both_ends;
  bit                     traffic_on;

  cycles = link_plusarg("DRIFT_CYCLES", 400_000);
  up = ($urandom_range(1) != 0);
  both_ends = (mode == HOLD_BOTH_ENDS);
  traffic_on = (mode != HOLD_AT_ENTRY);
  wait_configured();
  hold_place_eyes(both_ends, up, (mode == HOLD_AT_ENTRY) ? HOLD_SPREAD_WIDE : HOLD_EDGE_SPREAD);
  wait_link_up();
  env.watch_stall = 1'b1;
  hold_predict = 1'b1;

  // Every lane trained on the copy near the end that it drifts toward
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      read_reg(d, LINK_REG_LANE_STATUS0 + 16'(8 * l), data);
      hold_passed[d][l] = data[1];
      tb_check(data[1], $sformatf("die %0d: lane %0d failed eye training", d, l));
    end
    link_clear_counters(d);
    move_read(d, moves, fails);
    falls[d] = env.st[d].link_falls;
  end
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      tb_check((u_channel.eye_centre(dir, l) >= NUM_CODES / 2) == hold_drift_up[dir][l], $sformatf(
               "%s lane %0d trained on the copy at code %0d",
               u_channel.dir_name(
                   dir
               ),
               l,
               u_channel.eye_centre(
                   dir, l
               )
               ));
      u_channel.set_drift(dir, l, LINK_DRIFT_PERIOD, hold_drift_up[dir][l] ? 1 : -1);
    end
    hold_flits[dir] = u_channel.mon_hold_flits[dir];
  end
  drift_meter_start();
  if (both_ends) tb_note("half of the lanes of each direction drift to each range end");
  else tb_note($sformatf("every lane drifts toward code %0d", up ? NUM_CODES - 1 : 0));
  move_clear();
  move_watch = 1'b1;

  // Residency over the whole run, from the register and from the port
  for (int d = 0; d < 2; d++) begin
    read_reg(d, IDLE_COUNTER_ADDR[IDLE_CNT_TX_CYCLES], data);
    idle_read[d][IDLE_CNT_TX_CYCLES] += longint'(data);
    port_start[d] = idle_seen[d][IDLE_CNT_TX_CYCLES];
  end
  for (int d = 0; d < 2; d++) begin
    entries[d]   = u_channel.mon_entries[d];
    stay_step[d] = 0;
  end
  delivered    = g_deliveries;
  start        = g_cycle;

  hold_running = 1'b1;
  fork
    if (traffic_on) hold_sparse_traffic(0);
    if (traffic_on) hold_sparse_traffic(1);
    hold_watch(cycles);
    begin
      while (hold_running) begin
        @(posedge clk);
        for (int d = 0; d < 2; d++) begin
          if (hold_expect_cause[d].size() > 0) hold_check_status(d);
          if (mode == HOLD_AT_ENTRY && u_channel.mon_entries[d] != entries[d]) begin
            entries[d] = u_channel.mon_entries[d];
            hold_next_stay(d, stay_step[d]);
          end
        end
      end
      gen_stop = 1'b1;
      for (int d = 0; d < 2; d++) begin
        read_reg(d, IDLE_COUNTER_ADDR[IDLE_CNT_TX_CYCLES], idle_count[d]);
        idle_read[d][IDLE_CNT_TX_CYCLES] += longint'(idle_count[d]);
        port_start[d] = idle_seen[d][IDLE_CNT_TX_CYCLES] - port_start[d];
      end
      elapsed = g_cycle - start;
    end
  join
  drift_meter_check(label);
  for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, 0);
  gen_stop = 1'b0;
  idle_drain();
  for (int d = 0; d < 2; d++) begin
    while (hold_expect_cause[d].size() > 0) hold_check_status(d);
  end
  move_watch   = 1'b0;
  hold_predict = 1'b0;

  // Figures
  $display(
      "RESULT %s over %0d cycles: worst code error %0d (limit %0d) in %0d lane cycles with words",
      label, elapsed, hold_worst_code, LINK_CODE_TOLERANCE, hold_carried);
  for (int dir = 0; dir < 2; dir++) begin
    string list;
    $display(
        "RESULT %s %s: nearest edge %0d codes from the range end with the data sampler, %0d with the monitor",
        label, u_channel.dir_name(dir), hold_worst_data[dir], hold_worst_mon[dir]);
    $display("RESULT %s %s: %0d moves down, %0d up, %0d flits with hold, %0d idle periods", label,
             u_channel.dir_name(dir), move_total(dir, 1'b1), move_total(dir, 1'b0),
             u_channel.mon_hold_flits[dir] - hold_flits[dir], idle_periods[dir]);
    $display(
        "RESULT %s dir %0d residency from PM_TX_IDLE_CYCLES %0.4f (%0d of %0d cycles, target %0.2f, not checked)",
        label, dir, real'(idle_count[dir]) / real'(elapsed), idle_count[dir], elapsed,
        IDLE_RESIDENCY_TARGET);
    $display(
        "RESULT %s dir %0d residency at the port %0.4f (%0d of %0d cycles, target %0.2f, not checked)",
        label, dir, real'(port_start[dir]) / real'(elapsed), port_start[dir], elapsed,
        IDLE_RESIDENCY_TARGET);
    list = "";
    foreach (hold_windows[dir][i]) begin
      list = {list, $sformatf(" %0.3f", real'(hold_windows[dir][i]) / real'(HOLD_WINDOW))};
    end
    $display("RESULT %s dir %0d residency per %0d-cycle window:%s", label, dir, HOLD_WINDOW, list);
    $display(
        "RESULT %s die %0d: %0d exits by HOLD (%0d with no hold bit seen), %0d exit causes read back, %0d hold bits read back",
        label, dir, hold_exits_by_hold[dir], hold_exits_unseen[dir], hold_exits_checked[dir],
        hold_status_checked[dir]);
  end

  // Checks
  tb_check(hold_worst_code <= LINK_CODE_TOLERANCE && hold_off_centre == 0, $sformatf(
           "data codes off the eye centre in %0d lane cycles, worst %0d codes",
           hold_off_centre,
           hold_worst_code
           ));
  if (traffic_on) tb_check(g_deliveries > delivered, "no traffic delivered during the drift");

  // In the sweep a hold must meet an entry of each die and end its idle
  // period before the refresh interval
  if (mode == HOLD_AT_ENTRY) begin
    for (int d = 0; d < 2; d++) begin
      tb_check(hold_exits_by_hold[d] > 0, $sformatf(
               "die %0d: no exit by HOLD in %0d idle periods of the sweep", d, idle_periods[d]));
    end
  end

  for (int dir = 0; dir < 2; dir++) begin
    int rx;
    rx = link_rx_die(dir);
    tb_check(u_channel.mon_hold_flits[dir] > hold_flits[dir], $sformatf(
             "die %0d: no flit with hold while its receiver moved lanes", dir));
    move_read(rx, moves, fails);
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      if (!hold_passed[rx][l]) continue;
      tb_check(moves[l] >= 1 && fails[l] == 0, $sformatf(
               "%s lane %0d: LANE_MOVE reads %0d moves and %0d failed",
               u_channel.dir_name(
                   dir
               ),
               l,
               moves[l],
               fails[l]
               ));
      tb_check(moves[l] == move_down[dir][l] + move_up[dir][l], $sformatf(
               "%s lane %0d: LANE_MOVE.MOVES reads %0d, data code changed copy %0d times",
               u_channel.dir_name(
                   dir
               ),
               l,
               moves[l],
               move_down[dir][l] + move_up[dir][l]
               ));
    end
  end
  for (int d = 0; d < 2; d++) begin
    logic [31:0] retrains;
    read_reg(d, REG_CRC_ERR, data);
    tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d under drift and HOLD", d, data));
    tb_check(u_channel.mon_crc_errors[d] == 0, $sformatf(
             "%s: flit monitor saw %0d flits with a bad CRC",
             u_channel.dir_name(
                 d
             ),
             u_channel.mon_crc_errors[d]
             ));
    read_reg(d, REG_RETRAIN, retrains);
    read_reg(d, REG_LINK_STATUS, data);
    tb_check(retrains == 0 && retrain_cause(data) == CAUSE_NONE && env.st[d].link_falls == falls[d],
             $sformatf(
             "die %0d: RETRAIN reads %0d, RETRAIN_CAUSE %s and o_link_up fell %0d times under drift",
             d,
             retrains,
             retrain_cause(
                 data
             ).name(),
             env.st[d].link_falls - falls[d]
             ));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d under drift and HOLD", d, data));
    idle_read_counters(d);
  end
endtask

// --------------------------------------------------------------------------
// Test selection
// --------------------------------------------------------------------------
task automatic hold_dispatch(input string name);
  case (name)
    "idle_hold_one_end":   test_idle_hold("idle_hold_one_end", HOLD_ONE_END);
    "idle_hold_both_ends": test_idle_hold("idle_hold_both_ends", HOLD_BOTH_ENDS);
    "idle_hold_entry":     test_idle_hold("idle_hold_entry", HOLD_AT_ENTRY);
    default:               $fatal(1, "unknown test %s", name);
  endcase
endtask
