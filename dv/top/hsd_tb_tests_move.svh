// ============================================================================
// hsd_tb_tests_move.svh : eye-copy moves and link-down loss counts
// ============================================================================

// --------------------------------------------------------------------------
// Registers and limits
// --------------------------------------------------------------------------
localparam logic [15:0] MOVE_REG_LANE_MOVE0 = 16'h0190;
localparam logic [15:0] MOVE_REG_LANE_STATUS0 = 16'h0100;
localparam logic [15:0] LOSS_REG_UNACK_FLITS = 16'h00D0;
localparam logic [15:0] LOSS_REG_MSG_TX_DISCARD0 = 16'h00D4;
localparam logic [15:0] LOSS_REG_MSG_RX_DISCARD0 = 16'h00E4;
localparam logic [15:0] LOSS_REG_STREAM_TX_DISCARD = 16'h00F4;
localparam logic [15:0] LOSS_REG_STREAM_RX_DISCARD = 16'h00F8;

// A data code that changes by half the range or more in one step is a jump
// to another eye copy. A jump back within MOVE_ABORT_CYCLES is an aborted
// move, whose data code returned to the old copy.
localparam int MOVE_JUMP_CODES = NUM_CODES / 4;
localparam int MOVE_ABORT_CYCLES = 2_000;

// An unacknowledged flit has 15 slots, so at most five messages or stream
// beats of four slots each have a slot in it.
localparam int LOSS_ITEMS_PER_FLIT = 5;

// Slow receiving fabric: message credits come back up to this many cycles
// late, and TREADY is high in this percentage of cycles. Delivery goes on in
// a retrain, so the fabric must stay this slow through a run of failed
// retrains for the receive queues to be full at the link-down.
localparam int LOSS_SLOW_RETURN = 1_000_000;
localparam int LOSS_SLOW_READY = 0;
localparam int LOSS_FILL_CYCLES = 3_000;

// --------------------------------------------------------------------------
// Data code jumps seen at the die ports
// --------------------------------------------------------------------------
// Every jump is kept in move_jumps with the die whose port shows it. The
// return of an aborted move is kept as a jump of its own, marked aborted.
typedef struct {
  longint cycle;
  int     die;
  int     lane;
  int     prev_code;
  int     code;
  bit     aborted;
} move_jump_t;

typedef move_jump_t move_jumps_t[$];

bit          move_watch;
longint      move_watched;
move_jumps_t move_jumps;
int          move_prev_code[2] [NUM_PHY_LANES];
bit          move_prev_up  [2];
longint      move_last_jump[2] [NUM_PHY_LANES];
int          move_last_sign[2] [NUM_PHY_LANES];
int          move_down     [2] [NUM_PHY_LANES];
int          move_up       [2] [NUM_PHY_LANES];
int          move_aborts   [2] [NUM_PHY_LANES];

// LANE_MOVE of each die, summed over the reads of move_take
int          move_sum_moves[2] [NUM_PHY_LANES];
int          move_sum_fails[2] [NUM_PHY_LANES];

function automatic void move_clear();
  move_jumps.delete();
  for (int dir = 0; dir < 2; dir++) begin
    move_prev_up[dir] = 1'b0;
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      move_last_jump[dir][l] = -1;
      move_last_sign[dir][l] = 0;
      move_down[dir][l]      = 0;
      move_up[dir][l]        = 0;
      move_aborts[dir][l]    = 0;
      move_sum_moves[dir][l] = 0;
      move_sum_fails[dir][l] = 0;
    end
  end
endfunction

function automatic int move_total(input int dir, input bit down);
  int count;
  count = 0;
  for (int l = 0; l < NUM_PHY_LANES; l++) count += down ? move_down[dir][l] : move_up[dir][l];
  return count;
endfunction

// Jumps of die d, in the order seen
function automatic move_jumps_t move_jumps_of(input int d);
  move_jumps_t jumps;
  foreach (move_jumps[i]) if (move_jumps[i].die == d) jumps.push_back(move_jumps[i]);
  return jumps;
endfunction

// Direction dir is received by die 1 - dir, whose code outputs it samples.
// move_watched gives the cycle of the last pass to watchers that read the
// jumps in the same cycle.
always @(negedge clk) begin
  if (env != null && move_watch) begin
    for (int dir = 0; dir < 2; dir++) begin
      int die;
      bit up;
      die = link_rx_die(dir);
      up  = env.st[die].link_up;
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        int code;
        int step;
        bit aborted;
        code = (dir == 0) ? int'(b_phy_data_code[l]) : int'(a_phy_data_code[l]);
        step = code - move_prev_code[dir][l];
        if (up && move_prev_up[dir] && (step >= MOVE_JUMP_CODES || step <= -MOVE_JUMP_CODES)) begin
          aborted = move_last_sign[dir][l] != 0 && (step > 0) != (move_last_sign[dir][l] > 0) &&
              g_cycle - move_last_jump[dir][l] <= MOVE_ABORT_CYCLES;
          if (aborted) begin
            if (move_last_sign[dir][l] < 0) move_down[dir][l]--;
            else move_up[dir][l]--;
            move_aborts[dir][l]++;
            move_last_sign[dir][l] = 0;
            tb_note($sformatf(
                    "%s lane %0d: data code back from %0d to %0d",
                    u_channel.dir_name(
                        dir
                    ),
                    l,
                    move_prev_code[dir][l],
                    code
                    ));
          end else begin
            if (step < 0) move_down[dir][l]++;
            else move_up[dir][l]++;
            move_last_sign[dir][l] = (step < 0) ? -1 : 1;
            move_last_jump[dir][l] = g_cycle;
            tb_note($sformatf(
                    "%s lane %0d: data code jumps from %0d to %0d",
                    u_channel.dir_name(
                        dir
                    ),
                    l,
                    move_prev_code[dir][l],
                    code
                    ));
          end
          move_jumps.push_back('{g_cycle, die, l, move_prev_code[dir][l], code, aborted});
        end
        move_prev_code[dir][l] = code;
      end
      move_prev_up[dir] = up;
    end
    move_watched = g_cycle;
  end
end

// --------------------------------------------------------------------------
// Lane status
// --------------------------------------------------------------------------
logic [31:0] lane_status[2][NUM_PHY_LANES];

// LANE_STATUS of every lane of both dies
task automatic lane_status_read();
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      read_reg(d, MOVE_REG_LANE_STATUS0 + 16'(8 * l), lane_status[d][l]);
    end
  end
endtask

function automatic bit lane_passed(input int d, input int l);
  return lane_status[d][l][1];
endfunction

function automatic bit lane_deskewed(input int d, input int l);
  return lane_status[d][l][3];
endfunction

// --------------------------------------------------------------------------
// Tracking updates seen at the die ports
// --------------------------------------------------------------------------
// In an update every passing lane of a receiver leaves its park code in
// cycle 0 and steps every 25 cycles until it parks again in cycle 351
// (Physical Layer, Eye Training, Tracking). An update start is a cycle in
// which all passing lanes but at most one change their monitor code after
// holding it for TRACK_QUIET cycles, so the copy walk of a move on one lane
// neither hides an update nor passes for one. With track_any_lane one lane
// that changes is enough, provided every passing lane has held its code
// that long. The watch runs while the die shows o_link_up, and the data code
// watch runs with it for the copy jumps.
localparam int TRACK_PERIOD = 4_096;
localparam int TRACK_QUIET = 100;
localparam int TRACK_WALK_END = 351;
localparam int TRACK_STEP = 352;

// A move starts in cycles 358 to 3,575 of an update period, the moves of a
// queue 510 cycles apart, and the data code shows the copy from cycle 427
// of the move (Physical Layer, Eye-copy move, Order and Sequence)
localparam int TRACK_MOVE_FIRST = 358;
localparam int TRACK_MOVE_LAST = 3_575;
localparam int TRACK_MOVE_SPACING = 510;
localparam int TRACK_MOVE_JUMP = 427;
localparam int TRACK_MOVES_PER_PERIOD = (TRACK_MOVE_LAST - TRACK_MOVE_FIRST) / TRACK_MOVE_SPACING + 1;

bit        track_on;
bit        track_any_lane;
phy_mask_t track_lanes    [2];
int        track_code     [2] [NUM_PHY_LANES];
int        track_held     [2] [NUM_PHY_LANES];
bit        track_up       [2];
longint    track_starts   [2] [            $];
longint    track_step_last[2];

function automatic void track_step(input int d);
  int lanes;
  int changed;
  int held_changed;
  bit held_all;
  bit up;
  up           = env.st[d].link_up;
  lanes        = 0;
  changed      = 0;
  held_changed = 0;
  held_all     = 1'b1;
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    int mon;
    mon = (d == 0) ? int'(a_phy_mon_code[l]) : int'(b_phy_mon_code[l]);
    if (track_lanes[d][l]) begin
      lanes++;
      if (track_held[d][l] < TRACK_QUIET) held_all = 1'b0;
      if (mon != track_code[d][l]) begin
        changed++;
        if (track_held[d][l] >= TRACK_QUIET) held_changed++;
        track_held[d][l] = 1;
      end else if (track_held[d][l] < TRACK_PERIOD) begin
        track_held[d][l]++;
      end
    end
    if (!up) track_held[d][l] = 0;
    track_code[d][l] = mon;
  end
  if (up && lanes > 0 && changed > 0) begin
    if (changed >= lanes - 1) track_step_last[d] = g_cycle;
    if (track_any_lane ? held_all : (held_changed >= lanes - 1)) track_starts[d].push_back(g_cycle);
  end
  track_up[d] = up;
endfunction

always @(negedge clk) begin
  if (env != null && track_on) begin
    for (int d = 0; d < 2; d++) track_step(d);
  end
end

function automatic void track_start(input bit any_lane);
  track_any_lane = any_lane;
  for (int d = 0; d < 2; d++) begin
    track_lanes[d] = '1;
    track_up[d] = 1'b0;
    track_step_last[d] = -1;
    track_starts[d].delete();
    for (int l = 0; l < NUM_PHY_LANES; l++) track_held[d][l] = 0;
  end
  move_clear();
  track_on   = 1'b1;
  move_watch = 1'b1;
endfunction

function automatic void track_stop();
  track_on   = 1'b0;
  move_watch = 1'b0;
endfunction

// Lanes that passed eye training
task automatic track_read_lanes();
  lane_status_read();
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) track_lanes[d][l] = lane_passed(d, l);
  end
endtask

function automatic longint track_last(input int d);
  return (track_starts[d].size() > 0) ? track_starts[d][$] : -1;
endfunction

// Start of the last update of die d at or before the cycle
function automatic longint track_start_before(input int d, input longint cycle);
  for (int i = track_starts[d].size() - 1; i >= 0; i--) begin
    if (track_starts[d][i] <= cycle) return track_starts[d][i];
  end
  return -1;
endfunction

// Waits for an update start of die d later than the cycle given
task automatic track_wait_start(input int d, input longint after, input longint limit,
                                output longint start);
  longint begun;
  begun = g_cycle;
  start = -1;
  while (start < 0 && g_cycle - begun < limit) begin
    @(posedge clk);
    if (track_last(d) > after) start = track_last(d);
  end
  tb_check(start >= 0, $sformatf("die %0d: no tracking update started in %0d cycles", d, limit));
endtask

// Every update of die d from cycle first to cycle last starts one period
// after the one before. Returns the number of gaps checked.
function automatic int track_check_period(input int d, input longint first,
                                          input longint last_cycle, input string label);
  int     gaps;
  int     wrong;
  longint gap_min;
  longint gap_max;
  longint last;
  gaps    = 0;
  wrong   = 0;
  gap_min = -1;
  gap_max = -1;
  last    = -1;
  foreach (track_starts[d][i]) begin
    longint gap;
    if (track_starts[d][i] < first || track_starts[d][i] > last_cycle) continue;
    if (last >= 0) begin
      gap = track_starts[d][i] - last;
      gaps++;
      if (gap_min < 0 || gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
      if (gap != TRACK_PERIOD) begin
        wrong++;
        if (wrong <= 5) begin
          tb_check(1'b0, $sformatf(
                   "%s: die %0d's update of cycle %0d starts %0d cycles after the last, expected %0d",
                   label,
                   d,
                   track_starts[d][i],
                   gap,
                   TRACK_PERIOD
                   ));
        end
      end
    end
    last = track_starts[d][i];
  end
  $display(
      "RESULT %s die %0d: %0d update gaps in cycles %0d to %0d, %0d to %0d cycles, %0d not %0d",
      label, d, gaps, first, last_cycle, gap_min, gap_max, wrong, TRACK_PERIOD);
  tb_check(wrong == 0, $sformatf(
           "%s: die %0d: %0d update gaps not %0d cycles", label, d, wrong, TRACK_PERIOD));
  return gaps;
endfunction

// Every copy jump of die d falls outside the walks of an update, in the
// cycle of a move start of a queue plus the jump
function automatic int track_check_jumps(input int d, input string label);
  int          walking;
  int          off_slot;
  int          slot_count[TRACK_MOVES_PER_PERIOD];
  string       slot_text;
  move_jumps_t jumps;
  for (int k = 0; k < TRACK_MOVES_PER_PERIOD; k++) slot_count[k] = 0;
  walking  = 0;
  off_slot = 0;
  jumps    = move_jumps_of(d);
  foreach (jumps[i]) begin
    longint start;
    longint phase;
    int     slot;
    start = track_start_before(d, jumps[i].cycle);
    phase = (start < 0) ? -1 : jumps[i].cycle - start;
    slot  = -1;
    if (phase >= TRACK_MOVE_FIRST + TRACK_MOVE_JUMP &&
        (phase - TRACK_MOVE_FIRST - TRACK_MOVE_JUMP) % TRACK_MOVE_SPACING == 0) begin
      slot = int'((phase - TRACK_MOVE_FIRST - TRACK_MOVE_JUMP) / TRACK_MOVE_SPACING);
      if (slot >= TRACK_MOVES_PER_PERIOD) slot = -1;
    end
    if (slot >= 0) slot_count[slot]++;
    if (phase >= 0 && phase <= TRACK_WALK_END) begin
      walking++;
      tb_check(1'b0, $sformatf(
               "%s: die %0d lane %0d: data code jumps to %0d in cycle %0d, cycle %0d of the update of cycle %0d, in its walks",
               label,
               d,
               jumps[i].lane,
               jumps[i].code,
               jumps[i].cycle,
               phase,
               start
               ));
    end else if (slot < 0) begin
      off_slot++;
      tb_check(1'b0, $sformatf(
               "%s: die %0d lane %0d: data code jumps to %0d in cycle %0d, cycle %0d of the update of cycle %0d, expected %0d + %0d k",
               label,
               d,
               jumps[i].lane,
               jumps[i].code,
               jumps[i].cycle,
               phase,
               start,
               TRACK_MOVE_FIRST + TRACK_MOVE_JUMP,
               TRACK_MOVE_SPACING
               ));
    end
  end
  slot_text = "";
  foreach (slot_count[k])
  slot_text = {slot_text, (k > 0) ? " " : "", $sformatf("%0d", slot_count[k])};
  $display(
      "RESULT %s die %0d: %0d copy jumps, %0d in the walks of an update, %0d off the move slots, per slot %s",
      label, d, jumps.size(), walking, off_slot, slot_text);
  return jumps.size();
endfunction

// LANE_MOVE of every lane of die d, cleared by the read
task automatic move_read(input int d, output int moves[NUM_PHY_LANES],
                         output int fails[NUM_PHY_LANES]);
  logic [31:0] data;
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    read_reg(d, MOVE_REG_LANE_MOVE0 + 16'(4 * l), data);
    moves[l] = int'(data[15:0]);
    fails[l] = int'(data[31:16]);
  end
endtask

// The same read, added to the sums for move_compare
task automatic move_take(input int d, output int moves[NUM_PHY_LANES],
                         output int fails[NUM_PHY_LANES]);
  move_read(d, moves, fails);
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    move_sum_moves[d][l] += moves[l];
    move_sum_fails[d][l] += fails[l];
  end
endtask

// LANE_MOVE, summed over the reads since move_clear, against the jumps seen
// since then: every completed move changed the copy, and every abort jumped
// there and back
task automatic move_compare(input string when, output int failed[2]);
  int moves[NUM_PHY_LANES];
  int fails[NUM_PHY_LANES];
  for (int dir = 0; dir < 2; dir++) begin
    int d;
    d = link_rx_die(dir);
    move_take(d, moves, fails);
    failed[dir] = 0;
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      failed[dir] += move_sum_fails[d][l];
      tb_check(move_sum_moves[d][l] == move_down[dir][l] + move_up[dir][l], $sformatf(
               "%s lane %0d %s: LANE_MOVE.MOVES reads %0d, data code changed copy %0d times",
               u_channel.dir_name(
                   dir
               ),
               l,
               when,
               move_sum_moves[d][l],
               move_down[dir][l] + move_up[dir][l]
               ));
      tb_check(move_sum_fails[d][l] >= move_aborts[dir][l], $sformatf(
               "%s lane %0d %s: LANE_MOVE.MOVE_FAIL reads %0d after %0d aborted jumps",
               u_channel.dir_name(
                   dir
               ),
               l,
               when,
               move_sum_fails[d][l],
               move_aborts[dir][l]
               ));
    end
  end
endtask

// ============================================================================
// Eye-copy move that cannot be made
// ============================================================================
// Lane 3 of direction A to B trains on the copy centred at code 94 of an eye
// 40 codes wide and drifts up by one code per 2,048 cycles. Shortly before
// its upper edge reaches code 125 the channel narrows the copy 64 codes lower
// to MOVE_FAIL_WIDTH codes, below the minimum eye width, so the move fails
// and the receiver retrains. The copy opens again once the retrain starts.
localparam int MOVE_FAIL_LANE = 3;
localparam int MOVE_FAIL_WIDTH = 4;

// One code short of the due edge of code 122, so that no update can have
// found the lane due before the copy closes
localparam int MOVE_FAIL_CLOSE_EDGE = NUM_CODES - 1 - 5 - 1;

task automatic test_move_fail();
  logic        [31:0] data;
  bit                 reached;
  int                 half;
  int                 moves   [NUM_PHY_LANES];
  int                 fails   [NUM_PHY_LANES];
  int unsigned        falls   [            2];
  longint             closed;

  wait_configured();
  u_channel.set_eye(0, MOVE_FAIL_LANE, 30, 40);
  u_channel.set_mon_offset(0, MOVE_FAIL_LANE, 0);
  half = u_channel.eye_width[0][MOVE_FAIL_LANE] / 2 - 1;
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) begin
    link_clear_counters(d);
    move_read(d, moves, fails);
    falls[d] = env.st[d].link_falls;
  end
  tb_check(u_channel.eye_centre(0, MOVE_FAIL_LANE) > NUM_CODES / 2, $sformatf(
           "lane %0d trained on the copy at code %0d, not the upper one",
           MOVE_FAIL_LANE,
           u_channel.eye_centre(
               0, MOVE_FAIL_LANE
           )
           ));
  move_clear();
  move_watch = 1'b1;

  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(2_000);
      u_channel.set_drift(0, MOVE_FAIL_LANE, 2_048, 1);
      while (u_channel.eye_centre(
          0, MOVE_FAIL_LANE
      ) + half < MOVE_FAIL_CLOSE_EDGE && env.st[1].link_up) begin
        @(posedge clk);
      end
      tb_check(env.st[1].link_up, "die 1 left the active state before the copy was closed");
      u_channel.set_copy_width(0, MOVE_FAIL_LANE, u_channel.data_code_of(0, MOVE_FAIL_LANE
                               ) - CODES_PER_UI, MOVE_FAIL_WIDTH);
      closed = g_cycle;
      tb_note($sformatf(
              "move_fail: copy below code %0d narrowed to %0d codes",
              u_channel.data_code_of(
                  0, MOVE_FAIL_LANE
              ),
              MOVE_FAIL_WIDTH
              ));

      wait_state(1, 1'b0, 40_000, reached, data);
      tb_check(reached, "die 1 did not retrain when the move could not be made");
      $display("RESULT move_fail: retrain %0d cycles after the copy was narrowed",
               g_cycle - closed);
      u_channel.set_copy_width(0, MOVE_FAIL_LANE, 0, -1);
      u_channel.set_drift(0, MOVE_FAIL_LANE, 0, 0);
      check_retrain_cause(1, CAUSE_MOVE_FAIL, "after the failed move");
      wait_link_up();
      wait_cycles(2_000);

      check_retrain_cause(1, CAUSE_MOVE_FAIL, "after the retrain");
      check_retrain_cause(0, CAUSE_PARTNER, "after the partner's failed move");
      move_read(1, moves, fails);
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        $display("RESULT move_fail lane %0d: MOVES %0d, MOVE_FAIL %0d", l, moves[l], fails[l]);
        tb_check(
            moves[l] == 0 && fails[l] == ((l == MOVE_FAIL_LANE) ? 1 : 0), $sformatf(
            "die 1 lane %0d: LANE_MOVE reads %0d moves and %0d failed moves", l, moves[l], fails[l]
            ));
      end
      tb_check(move_down[0][MOVE_FAIL_LANE] + move_up[0][MOVE_FAIL_LANE] == 0, $sformatf(
               "lane %0d: data code changed copy %0d times before the retrain",
               MOVE_FAIL_LANE,
               move_down[0][MOVE_FAIL_LANE] + move_up[0][MOVE_FAIL_LANE]
               ));
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_RETRAIN, data);
        tb_check(data == 1, $sformatf("die %0d: RETRAIN reads %0d, expected 1", d, data));
        read_reg(d, REG_LINK_DOWN, data);
        tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d", d, data));
        read_reg(d, REG_CRC_ERR, data);
        $display("RESULT move_fail die %0d: %0d CRC errors", d, data);
        tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d", d, data));
        tb_check(env.st[d].link_falls == falls[d] + 1, $sformatf(
                 "die %0d: o_link_up fell %0d times", d, env.st[d].link_falls - falls[d]));
      end
      move_watch = 1'b0;
      wait_cycles(4_000);
      gen_stop = 1'b1;
    end
  join
endtask

// ============================================================================
// Items lost at a link-down against the discard counters
// ============================================================================
// For each direction, message class and the stream: lost = TX discards of
// the sender + RX discards of the receiver + x, 0 <= x <= 5 x UNACK_FLITS of
// the sender. Counts are summed over every read from loss_start on, so reads
// taken at the link-down and at the end of the test add up. A die reset
// since loss_start has lost its own counts, so only the partner's part is
// checked as a lower bound.
bit              loss_on;
int unsigned     loss_resets     [2];
longint unsigned loss_msg_tx     [2] [4];
longint unsigned loss_msg_rx     [2] [4];
longint unsigned loss_stream_tx  [2];
longint unsigned loss_stream_rx  [2];
longint unsigned loss_unacked    [2];
int unsigned     loss_base_msg   [2] [4];
longint unsigned loss_base_stream[2];

// One read of every loss counter of die d, added to the sums
task automatic loss_read(input int d, output longint unsigned messages,
                         output longint unsigned beats);
  logic [31:0] data;
  messages = 0;
  for (int c = 0; c < 4; c++) begin
    read_reg(d, LOSS_REG_MSG_TX_DISCARD0 + 16'(4 * c), data);
    loss_msg_tx[d][c] += data;
    messages += data;
    read_reg(d, LOSS_REG_MSG_RX_DISCARD0 + 16'(4 * c), data);
    loss_msg_rx[d][c] += data;
    messages += data;
  end
  read_reg(d, LOSS_REG_STREAM_TX_DISCARD, data);
  loss_stream_tx[d] += data;
  beats = data;
  read_reg(d, LOSS_REG_STREAM_RX_DISCARD, data);
  loss_stream_rx[d] += data;
  beats += data;
  read_reg(d, LOSS_REG_UNACK_FLITS, data);
  loss_unacked[d] += data;
endtask

task automatic loss_start();
  longint unsigned        messages;
  longint unsigned        beats;
  logic            [31:0] data;
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_MSG_DISCARD, data);
    read_reg(d, REG_ST_DISCARD, data);
    loss_read(d, messages, beats);
    loss_resets[d] = env.st[d].resets;
    loss_stream_tx[d] = 0;
    loss_stream_rx[d] = 0;
    loss_unacked[d] = 0;
    for (int c = 0; c < 4; c++) begin
      loss_msg_tx[d][c]   = 0;
      loss_msg_rx[d][c]   = 0;
      loss_base_msg[d][c] = env.msg_model[d].lost_class[c];
    end
    loss_base_stream[d] = 0;
    foreach (env.st_model[d].gone_q[i]) begin
      loss_base_stream[d] += env.st_model[d].gone_q[i].sent_beats -
          env.st_model[d].gone_q[i].delivered_beats;
    end
  end
  loss_on = 1'b1;
endtask

// Counters read while the link is quiet after a link-down: MSG_DISCARD and
// STREAM_DISCARD must equal the sums of their parts over the same time
task automatic loss_collect_down(input int d);
  logic            [31:0] messages_total;
  logic            [31:0] beats_total;
  longint unsigned        messages;
  longint unsigned        beats;
  read_reg(d, REG_MSG_DISCARD, messages_total);
  read_reg(d, REG_ST_DISCARD, beats_total);
  loss_read(d, messages, beats);
  $display("RESULT loss die %0d at the link-down: MSG_DISCARD %0d, STREAM_DISCARD %0d, %s %0d", d,
           messages_total, beats_total, "UNACK_FLITS", loss_unacked[d]);
  tb_check(messages_total == messages && beats_total == beats, $sformatf(
           "die %0d: MSG_DISCARD %0d and STREAM_DISCARD %0d, their parts add to %0d and %0d",
           d,
           messages_total,
           beats_total,
           messages,
           beats
           ));
endtask

function automatic void loss_judge(input string what, input longint unsigned lost,
                                   input longint unsigned tx, input longint unsigned rx,
                                   input longint unsigned unacked, input bit sender_reset,
                                   input bit receiver_reset);
  longint unsigned slack;
  slack = LOSS_ITEMS_PER_FLIT * unacked;
  $display("RESULT loss %s: lost %0d, TX discards %0d, RX discards %0d, UNACK_FLITS %0d%s", what,
           lost, tx, rx, unacked,
           sender_reset ? " (sender reset)" : receiver_reset ? " (receiver reset)" : "");
  if (sender_reset && receiver_reset) return;
  if (sender_reset) begin
    tb_check(lost >= rx, $sformatf("%s: %0d lost, fewer than the %0d RX discards", what, lost, rx));
  end else if (receiver_reset) begin
    tb_check(lost >= tx, $sformatf("%s: %0d lost, fewer than the %0d TX discards", what, lost, tx));
  end else begin
    tb_check(lost >= tx + rx && lost <= tx + rx + slack, $sformatf(
             "%s: %0d lost, discards %0d + %0d with up to %0d in %0d unacknowledged flits",
             what,
             lost,
             tx,
             rx,
             slack,
             unacked
             ));
  end
endfunction

// After the last delivery: every item not delivered by now is lost
task automatic loss_check();
  longint unsigned messages;
  longint unsigned beats;
  for (int d = 0; d < 2; d++) loss_read(d, messages, beats);
  for (int s = 0; s < 2; s++) begin
    int r;
    bit sender_reset;
    bit receiver_reset;
    r              = 1 - s;
    sender_reset   = env.st[s].resets != loss_resets[s];
    receiver_reset = env.st[r].resets != loss_resets[r];
    for (int c = 0; c < 4; c++) begin
      loss_judge($sformatf("dir %0d class %0d messages", s, c), env.msg_model[s].undelivered(c
                 ) - loss_base_msg[s][c], loss_msg_tx[s][c], loss_msg_rx[r][c], loss_unacked[s],
                 sender_reset, receiver_reset);
    end
    loss_judge($sformatf("dir %0d stream beats", s),
               env.st_model[s].undelivered_beats() - loss_base_stream[s], loss_stream_tx[s],
               loss_stream_rx[r], loss_unacked[s], sender_reset, receiver_reset);
  end
endtask

// Receiving fabrics that return message credits late and rarely take a
// stream beat, given time to fill the receive queues before a link-down
int unsigned loss_saved_return;
int unsigned loss_saved_ready;

task automatic loss_slow_fabric(input bit slow);
  if (slow) begin
    loss_saved_return    = cfg.msg_return_delay;
    loss_saved_ready     = cfg.st_ready_pct;
    cfg.msg_return_delay = LOSS_SLOW_RETURN;
    cfg.st_ready_pct     = LOSS_SLOW_READY;
    wait_cycles(LOSS_FILL_CYCLES);
  end else begin
    cfg.msg_return_delay = loss_saved_return;
    cfg.st_ready_pct     = loss_saved_ready;
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < 4; c++) begin
        for (int i = 0; i < env.msg[d].rx_return[c].size(); i++) begin
          if (env.msg[d].rx_return[c][i] > g_cycle + loss_saved_return) begin
            env.msg[d].rx_return[c][i] = g_cycle + i;
          end
        end
      end
    end
  end
endtask
