// ============================================================================
// hsd_tb_tests_move.svh : eye-copy moves and link-down loss counts
// ============================================================================

// --------------------------------------------------------------------------
// Registers and limits
// --------------------------------------------------------------------------
localparam logic [15:0] MOVE_REG_LANE_MOVE0 = 16'h0190;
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
bit     move_watch;
int     move_prev_code[2] [NUM_PHY_LANES];
bit     move_prev_up  [2];
longint move_last_jump[2] [NUM_PHY_LANES];
int     move_last_sign[2] [NUM_PHY_LANES];
int     move_down     [2] [NUM_PHY_LANES];
int     move_up       [2] [NUM_PHY_LANES];
int     move_aborts   [2] [NUM_PHY_LANES];

function automatic void move_clear();
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      move_last_jump[dir][l] = -1;
      move_last_sign[dir][l] = 0;
      move_down[dir][l]      = 0;
      move_up[dir][l]        = 0;
      move_aborts[dir][l]    = 0;
    end
  end
endfunction

function automatic int move_total(input int dir, input bit down);
  int count;
  count = 0;
  for (int l = 0; l < NUM_PHY_LANES; l++) count += down ? move_down[dir][l] : move_up[dir][l];
  return count;
endfunction

// Direction dir is received by die 1 - dir, whose code outputs it samples
always @(negedge clk) begin
  if (env != null && move_watch) begin
    for (int dir = 0; dir < 2; dir++) begin
      bit up;
      up = env.st[link_rx_die(dir)].link_up;
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        int code;
        int step;
        code = (dir == 0) ? int'(b_phy_data_code[l]) : int'(a_phy_data_code[l]);
        step = code - move_prev_code[dir][l];
        if (up && move_prev_up[dir] && (step >= MOVE_JUMP_CODES || step <= -MOVE_JUMP_CODES)) begin
          if (move_last_sign[dir][l] != 0 && (step > 0) != (move_last_sign[dir][l] > 0) &&
              g_cycle - move_last_jump[dir][l] <= MOVE_ABORT_CYCLES) begin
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
        end
        move_prev_code[dir][l] = code;
      end
      move_prev_up[dir] = up;
    end
  end
end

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

// Registers against the jumps seen since move_clear: every completed move
// changed the copy, and every abort jumped there and back
task automatic move_compare(input string when, output int failed[2]);
  int moves[NUM_PHY_LANES];
  int fails[NUM_PHY_LANES];
  for (int dir = 0; dir < 2; dir++) begin
    move_read(link_rx_die(dir), moves, fails);
    failed[dir] = 0;
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      failed[dir] += fails[l];
      tb_check(moves[l] == move_down[dir][l] + move_up[dir][l], $sformatf(
               "%s lane %0d %s: LANE_MOVE.MOVES reads %0d, data code changed copy %0d times",
               u_channel.dir_name(
                   dir
               ),
               l,
               when,
               moves[l],
               move_down[dir][l] + move_up[dir][l]
               ));
      tb_check(fails[l] >= move_aborts[dir][l], $sformatf(
               "%s lane %0d %s: LANE_MOVE.MOVE_FAIL reads %0d after %0d aborted jumps",
               u_channel.dir_name(
                   dir
               ),
               l,
               when,
               fails[l],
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
