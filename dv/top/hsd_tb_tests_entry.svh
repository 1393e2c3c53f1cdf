// ============================================================================
// hsd_tb_tests_entry.svh : retrains and idle entries around a flit in progress
// ============================================================================

// --------------------------------------------------------------------------
// Limits
// --------------------------------------------------------------------------
localparam int OFFSET_SETTLE_CYCLES = 3_000;
localparam int OFFSET_FALL_LIMIT = 2_000;
localparam int OFFSET_PARTNER_LIMIT = 20_000;

// Consecutive request cycles per die: two flits at either width
localparam int OFFSET_FLITS_SWEPT = 2;

localparam int WINDOW_KEEP_ALIVE = 128;
localparam int WINDOW_STAY_MARGIN = 64;
localparam int WINDOW_SIDE = 8;
localparam int WINDOW_REACH = 64;
localparam int WINDOW_ROUND_LIMIT = 4_000;

// The first IDLE flit reaches the wire after the decision, the wait for the
// next flit start and the lane stage, and an offer reaches the egress queue
// some cycles after the port takes it. The first sweep of a die is centred
// this far before the IDLE flit of its calibration round.
localparam int WINDOW_LEAD_GUESS = 8;

localparam int WINDOW_KINDS = 3;
localparam int WINDOW_MESSAGE = 0;
localparam int WINDOW_WRITE = 1;
localparam int WINDOW_BEAT = 2;

// --------------------------------------------------------------------------
// Wire observer
// --------------------------------------------------------------------------
// Word positions count the cycles of a flit on the wire, 0 to 3 at full
// width and 0 to 7 at half width, where a beat takes two words. A marker due in the next word gives -1 and
// lanes outside a flit stream give -2.
int entry_pos_prev[2];
bit entry_up_prev[2];
int unsigned entry_falls[2];
int entry_fall_tx_pos[2];
int entry_fall_rx_pos[2];
bit entry_fall_flit_wait[2];
longint unsigned entry_fall_flits[2];
bit entry_fall_flit_data[2];
int entry_fall_flit_seq[2];
int entry_acked[2];
longint entry_ack_cycle[2];

// Word positions of each die's transmit flit at its falls
int offset_reached[2][$];

function automatic int entry_flit_cycles(input int dir);
  return (u_channel.mon[dir].width == NUM_HALF_LANES) ? 2 * BEATS_PER_FLIT : BEATS_PER_FLIT;
endfunction

function automatic int entry_next_pos(input int dir);
  int per_beat;
  if (u_channel.mon[dir].state != 1) return -2;
  if (u_channel.mon[dir].beat == 0 && u_channel.mon[dir].cycle_in_beat == 0 &&
      u_channel.mon[dir].flits_since_marker == MARKER_INTERVAL) begin
    return -1;
  end
  per_beat = (u_channel.mon[dir].width == NUM_HALF_LANES) ? 2 : 1;
  return per_beat * u_channel.mon[dir].beat + u_channel.mon[dir].cycle_in_beat;
endfunction

function automatic string entry_pos_name(input int dir, input int pos);
  if (pos == -1) return "marker";
  if (pos < 0) return "no flit";
  if (entry_flit_cycles(dir) == BEATS_PER_FLIT) return $sformatf("beat %0d", pos);
  return $sformatf("beat %0d word %0d", pos / 2, pos % 2);
endfunction

// The link state and the monitor both move at the rising edge, so at the
// falling edge after a fall of o_link_up the word of its first low cycle is
// the one that the previous falling edge saw as next.
task automatic entry_observer();
  int        pos_now[2];
  bit        link;
  flit_hdr_t hdr;
  for (int dir = 0; dir < 2; dir++) begin
    entry_pos_prev[dir] = -2;
    entry_acked[dir] = -1;
    entry_ack_cycle[dir] = -1;
  end
  forever begin
    @(negedge clk);
    if (env == null) continue;
    for (int dir = 0; dir < 2; dir++) pos_now[dir] = entry_next_pos(dir);
    for (int d = 0; d < 2; d++) begin
      link = env.st[d].link_up;
      if (!link && entry_up_prev[d]) begin
        entry_falls[d]++;
        entry_fall_tx_pos[d] = entry_pos_prev[d];
        entry_fall_rx_pos[d] = entry_pos_prev[1-d];
        entry_fall_flit_wait[d] = (entry_pos_prev[d] >= 0);
        entry_fall_flits[d] = u_channel.mon_flits[d];
        entry_fall_flit_seq[d] = -1;
      end
      entry_up_prev[d] = link;
    end

    // The flit that held the first low word still ends on the wire
    for (int d = 0; d < 2; d++) begin
      if (entry_fall_flit_wait[d] && u_channel.mon_flits[d] != entry_fall_flits[d]) begin
        hdr = flit_hdr_t'(u_channel.mon_last_flit[d][8*240+:32]);
        entry_fall_flit_data[d] = hdr.is_data;
        entry_fall_flit_seq[d] = int'(hdr.seq);
        entry_fall_flit_wait[d] = 1'b0;
      end
    end

    for (int dir = 0; dir < 2; dir++) begin
      entry_pos_prev[dir] = pos_now[dir];
      if (u_channel.mon[dir].seq_known && u_channel.mon[dir].acked != entry_acked[dir]) begin
        entry_acked[dir] = u_channel.mon[dir].acked;
        entry_ack_cycle[dir] = g_cycle;
      end
    end
  end
endtask

// Requests, write beats, messages and frames of direction dir that matched
// their expected items at delivery
function automatic longint unsigned entry_matched(input int dir);
  return longint'(env.axi_model[dir].delivered_aw + env.axi_model[dir].delivered_ar) +
      env.slave[1-dir].beats_matched + longint'(env.msg_model[dir].matched()) +
      longint'(env.st_model[dir].frames_done);
endfunction

// Three lanes of each direction dead from the start with +HALF_WIDTH, as in
// the half-width test
task automatic entry_width_setup(output phy_mask_t good[2]);
  int dead[2][3];
  dead = '{'{2, 9, 15}, '{0, 3, 5}};
  good = '{default: '1};
  if (!$test$plusargs("HALF_WIDTH")) return;
  wait_configured();
  for (int dir = 0; dir < 2; dir++) begin
    for (int i = 0; i < 3; i++) begin
      u_channel.set_lane_dead(dir, dead[dir][i]);
      good[dir][dead[dir][i]] = 1'b0;
    end
  end
endtask

// Nothing taken from a fabric was lost on either side, and no request ended
// in SLVERR, because a retrain only back-pressures
function automatic void entry_check_no_loss(input string what);
  for (int d = 0; d < 2; d++) begin
    tb_check(
        env.axi_model[d].lost == 0 && env.msg_model[d].lost == 0 &&
                 env.st_model[d].lost == 0 && env.st_model[d].aborts == 0,
        $sformatf(
        "dir %0d: %0d AXI requests, %0d messages and %0d frames lost, %0d frames aborted %s",
        d,
        env.axi_model[d].lost,
        env.msg_model[d].lost,
        env.st_model[d].lost,
        env.st_model[d].aborts,
        what
        ));
    tb_check(env.master[d].slverr_seen == 0, $sformatf(
             "die %0d: %0d AXI responses with SLVERR %s", d, env.master[d].slverr_seen, what));
  end
endfunction

// ==========================================================================
// Software retrain at every word of a flit
// ==========================================================================
// Waits for the falling edge before the first word of a flit on the wire of
// direction dir
task automatic offset_wait_boundary(input int dir);
  do @(negedge clk); while (entry_next_pos(dir) != 0);
endtask

// One software retrain on die d, requested offset cycles after a flit
// boundary of its own transmit direction. The request takes effect a fixed
// number of cycles after the APB access starts.
task automatic offset_round(input int d, input int offset);
  int unsigned     falls   [2];
  bit              fell;
  int              partner;
  longint unsigned matched [2];
  partner = 1 - d;
  for (int k = 0; k < 2; k++) falls[k] = env.st[k].link_falls;

  offset_wait_boundary(d);
  repeat (offset) @(posedge clk);
  sel_write_ctrl(d, sel_ctrl(d) | CTRL_SW_RETRAIN);
  link_wait_fall(d, falls[d], OFFSET_FALL_LIMIT, fell);
  tb_check(fell, $sformatf("die %0d stayed active after a software retrain", d));
  link_wait_fall(partner, falls[partner], OFFSET_PARTNER_LIMIT, fell);
  tb_check(fell, $sformatf("die %0d did not follow the partner's retrain", partner));
  wait_cycles(2 * entry_flit_cycles(d));

  offset_reached[d].push_back(entry_fall_tx_pos[d]);
  $display(
      "RESULT retrain_offsets die %0d offset %0d: left active at %s of its transmit flit %0d (%s), %s of the receive flit; die %0d followed at %s of its transmit flit",
      d, offset, entry_pos_name(d, entry_fall_tx_pos[d]), entry_fall_flit_seq[d],
      entry_fall_flit_data[d] ? "data" : "null", entry_pos_name(partner, entry_fall_rx_pos[d]),
      partner, entry_pos_name(partner, entry_fall_tx_pos[partner]));

  wait_link_up();
  check_retrain_cause(d, CAUSE_SOFTWARE, "after its software retrain");
  check_retrain_cause(partner, CAUSE_PARTNER, "after the partner's software retrain");
  for (int dir = 0; dir < 2; dir++) matched[dir] = entry_matched(dir);
  wait_cycles(OFFSET_SETTLE_CYCLES);
  for (int dir = 0; dir < 2; dir++) begin
    tb_check(entry_matched(dir) > matched[dir], $sformatf(
             "dir %0d: nothing delivered in %0d cycles after the retrain", dir, OFFSET_SETTLE_CYCLES
             ));
  end
endtask

// Every word position reached by the requesting die
function automatic bit offset_covered(input int d);
  bit seen[];
  seen = new[entry_flit_cycles(d)];
  for (int i = 0; i < offset_reached[d].size(); i++) begin
    if (offset_reached[d][i] >= 0 && offset_reached[d][i] < seen.size()) begin
      seen[offset_reached[d][i]] = 1'b1;
    end
  end
  foreach (seen[i]) if (!seen[i]) return 1'b0;
  return 1'b1;
endfunction

// Saturated traffic of every protocol. Each die requests a software retrain
// at each of two flits' worth of consecutive cycles after a flit boundary of
// its transmit wire. A marker in the way can shift a round by a word, so
// further rounds follow until every word position is reached.
task automatic test_retrain_offsets();
  phy_mask_t        good  [2];
  int               rounds[2];
  logic      [31:0] data;
  saturate();
  cfg.max_len = 63;
  entry_width_setup(good);
  fork
    entry_observer();
  join_none
  wait_link_up();
  env.watch_stall = 1'b1;
  check_lane_maps(good);
  sel_check_mode("after link-up");
  for (int d = 0; d < 2; d++) link_clear_counters(d);
  fork
    saturate_traffic();
    begin
      wait_cycles(OFFSET_SETTLE_CYCLES);
      for (int d = 0; d < 2; d++) begin
        int span;
        span = OFFSET_FLITS_SWEPT * entry_flit_cycles(d);
        rounds[d] = 0;
        for (int offset = 0; offset < span; offset++) begin
          offset_round(d, offset);
          rounds[d]++;
        end
        for (int offset = 0; offset < span && !offset_covered(d); offset++) begin
          offset_round(d, offset);
          rounds[d]++;
        end
        tb_check(offset_covered(d), $sformatf(
                 "die %0d: its retrains did not reach every word of a flit", d));
      end
      gen_stop = 1'b1;
    end
  join
  wait_idle(100_000);
  entry_check_no_loss("over the retrains");
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == rounds[0] + rounds[1], $sformatf(
             "die %0d: RETRAIN reads %0d after %0d retrains", d, data, rounds[0] + rounds[1]));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after the retrains", d, data));
    $display(
        "RESULT retrain_offsets die %0d: %0d retrains requested, %0d items delivered in dir %0d",
        d, rounds[d], entry_matched(d), d);
  end
endtask

// ==========================================================================
// Offer at the fabric around the idle entry decision
// ==========================================================================
hsd_tb_msg_item window_message;
hsd_tb_st_frame window_frame;
hsd_tb_axi_txn window_txn;

typedef struct {
  int unsigned    messages;
  int unsigned    requests;
  longint unsigned beats;
  int unsigned    writes;
  int unsigned    frames;
} window_count_t;

function automatic window_count_t window_sample(input int d);
  window_count_t count;
  count.messages = env.msg_model[d].matched();
  count.requests = env.axi_model[d].delivered_aw;
  count.beats    = env.slave[1-d].beats_matched;
  count.writes   = env.master[d].writes_done;
  count.frames   = env.st_model[d].frames_done;
  return count;
endfunction

function automatic string window_kind_name(input int kind);
  case (kind)
    WINDOW_MESSAGE: return "message";
    WINDOW_WRITE:   return "AXI write";
    default:        return "stream beat";
  endcase
endfunction

// An offer is presented at the next edge and taken at once, with no
// random delay of the agents
function automatic void window_offer(input int d, input int kind);
  logic [1:0] cls;
  case (kind)
    WINDOW_MESSAGE: begin
      cls = 2'($urandom_range(3));
      env.msg[d].push(cls);
      window_message = env.msg[d].tx_q[cls][$];
    end
    WINDOW_WRITE: begin
      window_txn = env.master[d].make_shape(1, -1, -1, 0, 0);
      env.master[d].push(window_txn);
      window_txn.aw_delay = 0;
      window_txn.w_delay  = 0;
      window_txn.w_first  = 1'b0;
    end
    default: begin
      window_frame = new();
      window_frame.max_beats = 1;
      void'(window_frame.draw());
      env.stream[d].push(window_frame);
    end
  endcase
endfunction

function automatic bit window_taken(input int kind);
  case (kind)
    WINDOW_MESSAGE: return window_message.sent_cycle != 0;
    WINDOW_WRITE:   return window_txn.accepted;
    default:        return window_frame.sent_beats != 0;
  endcase
endfunction

// Die d's transmitter awake, out of its stay and with nothing outstanding.
// Messages every 128 cycles, closer than the entry time, keep it out of idle
// until then.
task automatic window_keep_alive(input int d);
  longint start;
  start = g_cycle;
  do begin
    env.msg[d].push(2'($urandom_range(3)));
    wait_cycles(WINDOW_KEEP_ALIVE);
  end while ((idle_tx_prev[d] || u_channel.mon[d].state != 1 || env.busy() ||
              g_cycle < idle_last_marker[d] + idle_stay[d] + WINDOW_STAY_MARGIN) &&
             g_cycle - start < 4 * WINDOW_ROUND_LIMIT);
  tb_check(g_cycle - start < 4 * WINDOW_ROUND_LIMIT, $sformatf(
           "die %0d: link not settled %0d cycles into the keep-alive messages", d, g_cycle - start
           ));
endtask

// One message from die d, the last activity of the round. Returns the cycle
// in which the wire shows its ack in a clean flit of the partner, and the
// entries seen on the wire by then.
task automatic window_last_activity(input int d, output longint ack_at,
                                    output longint unsigned entries);
  longint          start;
  longint unsigned data_flits;
  bit              done;
  data_flits = u_channel.mon_data_flits[d];
  start = g_cycle;
  env.msg[d].push(2'($urandom_range(3)));
  do begin
    @(negedge clk);
    done = u_channel.mon_data_flits[d] != data_flits && !env.busy() &&
        u_channel.mon[d].acked == ((u_channel.mon[d].next_new - 1) & 255);
  end while (!done && g_cycle - start < WINDOW_ROUND_LIMIT);
  tb_check(done, $sformatf("die %0d: last message of the round not acknowledged", d));
  ack_at  = entry_ack_cycle[d];
  entries = u_channel.mon_entries[d];
endtask

// Round without an offer: the first IDLE flit after the ack, in cycles
task automatic window_calibrate(input int d, output int lead);
  longint          ack_at;
  longint unsigned entries;
  longint          start;
  window_keep_alive(d);
  window_last_activity(d, ack_at, entries);
  start = g_cycle;
  while (u_channel.mon_entries[d] == entries && g_cycle - start < WINDOW_ROUND_LIMIT) begin
    @(negedge clk);
  end
  tb_check(u_channel.mon_entries[d] != entries, $sformatf(
           "die %0d: no entry after the calibration round", d));
  lead = int'(u_channel.mon_entry_start[d] + idle_offset - ack_at);
  $display(
      "RESULT idle_entry_window die %0d: first IDLE flit %0d cycles after the ack (entry time %0d)",
      d, lead, idle_entry_time[d]);
endtask

// One offer offset cycles after the ack of the last activity. Outcome 1: the
// IDLE flits reached the wire ahead of the offer, so the offer came at or
// after the decision. Outcome 0: the offer went out first. Taken is the
// cycle of the handshake at the port, counted from the ack.
task automatic window_round(input int d, input int kind, input int offset, output int outcome,
                            output int taken);
  longint          ack_at;
  longint          start;
  longint          held;
  longint          taken_at;
  longint unsigned entries;
  longint unsigned data_flits;
  window_count_t   prior;
  window_count_t   later;
  bit              reached;

  window_keep_alive(d);
  window_last_activity(d, ack_at, entries);
  tb_check(g_cycle < ack_at + offset - 1, $sformatf(
           "die %0d: ack seen too late for an offer %0d cycles after it", d, offset));
  while (g_cycle < ack_at + offset - 1) @(negedge clk);

  prior      = window_sample(d);
  data_flits = u_channel.mon_data_flits[d];
  window_offer(d, kind);
  outcome  = -1;
  taken_at = -1;
  start    = g_cycle;
  while ((outcome < 0 || taken_at < 0) && g_cycle - start < WINDOW_ROUND_LIMIT) begin
    @(negedge clk);
    if (taken_at < 0 && window_taken(kind)) begin
      case (kind)
        WINDOW_MESSAGE: taken_at = window_message.sent_cycle;
        WINDOW_WRITE:   taken_at = window_txn.accept_cycle;
        default:        taken_at = g_cycle;
      endcase
    end
    if (outcome < 0 && u_channel.mon_entries[d] != entries) outcome = 1;
    else if (outcome < 0 && u_channel.mon_data_flits[d] != data_flits) outcome = 0;
  end
  taken = int'(taken_at - ack_at);
  tb_check(outcome >= 0 && taken_at >= 0, $sformatf(
           "die %0d: %s offered %0d cycles after the ack neither taken nor followed by a flit",
           d,
           window_kind_name(
               kind
           ),
           offset
           ));

  // An offer after the decision is owed. Taken before the lanes went idle,
  // it ends the idle at the minimum hold.
  if (outcome == 1) begin
    idle_wait_tx(d, 1'b1, 0, 64, reached);
    idle_wait_tx(d, 1'b0, 0, PM_MIN_HOLD + IDLE_EXIT_BOUND, reached);
    held = idle_tx_fall[d] - idle_tx_rise[d];
    if (taken_at <= idle_tx_rise[d]) begin
      tb_check(held >= PM_MIN_HOLD && held <= PM_MIN_HOLD + IDLE_EXIT_PIPE + IDLE_PORT_SLACK,
               $sformatf(
               "die %0d: idle held for %0d cycles with a %s owed from the entry, minimum hold %0d",
               d,
               held,
               window_kind_name(
                   kind
               ),
               PM_MIN_HOLD
               ));
    end else begin
      tb_check(held >= PM_MIN_HOLD && idle_tx_fall[d] - taken_at <= IDLE_EXIT_BOUND, $sformatf(
               "die %0d: idle held for %0d cycles and left %0d cycles after a %s",
               d,
               held,
               idle_tx_fall[d] - taken_at,
               window_kind_name(
                   kind
               )
               ));
    end
    idle_check_cause(d, PX_CHUNK, $sformatf(
                     "after a %s taken %0d cycles after the ack", window_kind_name(kind), taken));
  end

  // The offer crossed the link exactly once
  start = g_cycle;
  while (env.busy() && g_cycle - start < WINDOW_ROUND_LIMIT) @(posedge clk);
  later = window_sample(d);
  case (kind)
    WINDOW_MESSAGE: begin
      tb_check(later.messages - prior.messages == 1, $sformatf(
               "die %0d: %0d messages delivered for one offered %0d cycles after the ack",
               d,
               later.messages - prior.messages,
               taken
               ));
    end
    WINDOW_WRITE: begin
      tb_check(
          later.requests - prior.requests == 1 && later.beats - prior.beats == 1 &&
                   later.writes - prior.writes == 1,
          $sformatf(
          "die %0d: write offered %0d cycles after the ack gave %0d requests, %0d beats and %0d responses",
          d,
          taken,
          later.requests - prior.requests,
          later.beats - prior.beats,
          later.writes - prior.writes
          ));
    end
    default: begin
      tb_check(later.frames - prior.frames == 1, $sformatf(
               "die %0d: %0d frames delivered for one stream beat offered %0d cycles after the ack",
               d,
               later.frames - prior.frames,
               taken
               ));
    end
  endcase
endtask

// Offers of one kind from centre - 8 to centre + 8 cycles after the ack. The
// sweep then grows at either end until it holds 8 offers on each side of the
// decision, so the window covers the decision wherever it falls. The map
// shows the outcome of each offset, E for an entry ahead of the offer.
task automatic window_sweep(input int d, input int kind, inout int centre, inout int totals[2]);
  int    outcome;
  int    taken;
  int    count        [2];
  int    low;
  int    high;
  int    offset;
  int    late_offset;
  int    early_offset;
  int    late_taken;
  int    early_taken;
  string map;
  count        = '{0, 0};
  late_offset  = centre + WINDOW_REACH + 1;
  early_offset = centre - WINDOW_REACH - 1;
  late_taken   = late_offset;
  early_taken  = early_offset;
  low          = centre - WINDOW_SIDE;
  high         = low - 1;
  map          = "";
  while (high < centre + WINDOW_SIDE ||
         (count[0] < WINDOW_SIDE && low > centre - WINDOW_REACH) ||
         (count[1] < WINDOW_SIDE && high < centre + WINDOW_REACH)) begin
    if (high < centre + WINDOW_SIDE || count[0] >= WINDOW_SIDE || low <= centre - WINDOW_REACH) begin
      high++;
      offset = high;
    end else begin
      low--;
      offset = low;
    end
    window_round(d, kind, offset, outcome, taken);
    if (outcome < 0) continue;
    count[outcome]++;
    if (offset == high) map = {map, outcome ? "E" : "-"};
    else map = {outcome ? "E" : "-", map};
    if (outcome == 1 && offset < late_offset) begin
      late_offset = offset;
      late_taken  = taken;
    end
    if (outcome == 0 && offset > early_offset) begin
      early_offset = offset;
      early_taken  = taken;
    end
  end
  tb_check(count[0] >= WINDOW_SIDE && count[1] >= WINDOW_SIDE, $sformatf(
           "die %0d: %s offers from %0d to %0d cycles after the ack gave %0d before and %0d after the decision",
           d,
           window_kind_name(
               kind
           ),
           low,
           high,
           count[0],
           count[1]
           ));
  $display(
      "RESULT idle_entry_window die %0d %s: offers %0d to %0d cycles after the ack (%s), %0d with no entry before the offer, %0d with the entry first, last early offer taken at %0d, first late at %0d",
      d, window_kind_name(kind), low, high, map, count[0], count[1], early_taken, late_taken);
  totals[0] += count[0];
  totals[1] += count[1];
  if (count[0] > 0 && count[1] > 0) centre = (early_offset + late_offset + 1) / 2;
endtask

// One direction at a time counts towards the entry on an otherwise quiet
// link, and an offer of each kind is made once per idle round in each cycle
// around the decision
task automatic test_idle_entry_window();
  phy_mask_t        good    [2];
  logic      [31:0] data;
  int               lead;
  int               centre;
  int               totals  [2];
  bit               reached;
  idle_fast_fabric();
  entry_width_setup(good);
  idle_init();
  idle_watch = 1'b1;
  fork
    idle_observer();
    entry_observer();
  join_none
  wait_link_up();
  env.watch_stall = 1'b1;
  check_lane_maps(good);
  sel_check_mode("after link-up");
  for (int d = 0; d < 2; d++) link_clear_counters(d);
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  totals = '{0, 0};
  for (int d = 0; d < 2; d++) begin
    window_calibrate(d, lead);
    centre = lead - entry_flit_cycles(d) - WINDOW_LEAD_GUESS;
    for (int kind = 0; kind < WINDOW_KINDS; kind++) window_sweep(d, kind, centre, totals);
  end
  idle_drain();
  entry_check_no_loss("over the entry rounds");
  $display(
      "RESULT idle_entry_window: %0d rounds with no entry before the offer, %0d with the entry first",
      totals[0], totals[1]);
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d after the entry rounds", d, data));
    read_reg(d, REG_CRC_ERR, data);
    tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d after the entry rounds", d, data));
    idle_read_counters(d);
  end
endtask
