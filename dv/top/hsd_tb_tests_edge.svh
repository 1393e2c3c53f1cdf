// ============================================================================
// hsd_tb_tests_edge.svh : eye edge reached while lanes wait to move
// ============================================================================

// --------------------------------------------------------------------------
// Eye and drift of direction A to B
// --------------------------------------------------------------------------
// Every lane gets the same eye, 44 codes wide with copies centred at codes 30
// and 94, and drifts up in step with the others. Training takes the copy at
// 94, and the upper edges then pass code 122 in the same tracking update, so
// all 18 lanes fall due for a move down together. With +EDGE_LOW the copies
// sit at codes 33 and 97, training takes 33, and the eyes drift down until
// the lower edges pass code 5.
localparam int EDGE_CENTRE_HIGH = 30;
localparam int EDGE_CENTRE_LOW = 33;
localparam int EDGE_WIDTH = 44;
localparam int EDGE_HALF = (EDGE_WIDTH - 2) / 2;

// The eye drifts one code per 2,048 cycles, four times the specified rate.
// Much faster drift would carry the copy of a late move outside its copy
// walk, which starts up to about 3,400 cycles after the lane's last update.
// The drift stops one code short of the due edge until an update has
// measured it there, and the eyes then step over it, so that the next update
// finds every lane due with its high edge about 2 codes past code 122. The
// edges reach the range end two updates later, with lanes still waiting in
// the queue of 18 moves.
localparam int EDGE_DRIFT_PERIOD = 2_048;
localparam int EDGE_DUE_GAP = 5;

// An update is over 360 cycles after its start
localparam int EDGE_UPDATE_END = 360;

// A move down at offset 31 needs a deskew delay of at least one word. Lanes 0
// to 16 arrive at least two words ahead of lane 17, which comes last in the
// move order, so no move runs out of room. A move up needs a delay below 8
// words, which a spread of 200 UI always leaves.
localparam int EDGE_LATE_LANE = NUM_PHY_LANES - 1;
localparam int EDGE_LATE_SKEW_UI = 200;
localparam int EDGE_EARLY_SKEW_UI = 120;

// The update that finds the lanes due measures their high edges at code 123
// or 124, the next one at 125 or 126 and the one after that at the range
// end. Seven moves of a queue complete in each update period, and the
// update that requests the retrain starts none, so two periods of moves
// complete before the retrain.
localparam int EDGE_MOVES_MIN = 2 * TRACK_MOVES_PER_PERIOD;
localparam int EDGE_MOVES_MAX = 2 * TRACK_MOVES_PER_PERIOD;

// Limits
localparam int EDGE_DRIFT_LIMIT = 60_000;
localparam int EDGE_RETURN_LIMIT = 60_000;
localparam int EDGE_SETTLE_CYCLES = 32;
localparam int EDGE_TRAFFIC_CYCLES = 5_000;

// --------------------------------------------------------------------------
// Data sampler inside the eye
// --------------------------------------------------------------------------
bit edge_watch;
int edge_worst;
int edge_outside;

always @(negedge clk) begin
  if (env != null && edge_watch && env.st[link_rx_die(0)].link_up) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      int residual;
      residual = u_channel.eye_residual(0, l);
      if (residual < 0) residual = -residual;
      if (residual > edge_worst) edge_worst = residual;
      if (!u_channel.in_eye(0, l)) begin
        edge_outside++;
        if (edge_outside <= 10) begin
          tb_check(1'b0, $sformatf(
                   "lane %0d: data code %0d outside the eye centred at %0d",
                   l,
                   u_channel.data_code_of(
                       0, l
                   ),
                   u_channel.eye_centre(
                       0, l
                   )
                   ));
        end
      end
    end
  end
end

// Distance of the eye edge of lane 0 to the range end it drifts toward
function automatic int edge_gap();
  if ($test$plusargs("EDGE_LOW")) return u_channel.eye_centre(0, 0) - EDGE_HALF;
  return int'(NUM_CODES) - 1 - (u_channel.eye_centre(0, 0) + EDGE_HALF);
endfunction

// Waits for the first walk step of an update of die B's receiver
task automatic edge_wait_update();
  longint start;
  track_wait_start(1, g_cycle, 2 * TRACK_PERIOD, start);
endtask

// ============================================================================
// Eye edge at the range end behind a queue of moves
// ============================================================================
// Moves go one lane at a time, from lane 0 upwards after reset, so the lanes
// still waiting at the next update have an edge at code 127 (or 0). Die B
// then retrains with cause EYE_EDGE, and its partner with cause PARTNER.
task automatic test_eye_edge();
  bit                     low;
  int                     end_code;
  logic            [31:0] data;
  bit                     fell;
  bit                     reached;
  bit                     prefix;
  int                     moved_count;
  int                     jumps;
  int                     outer_edge;
  longint                 start;
  longint                 retrain_at;
  bit                     moved       [NUM_PHY_LANES];
  int                     edge_at     [NUM_PHY_LANES];
  int                     moves       [NUM_PHY_LANES];
  int                     fails       [NUM_PHY_LANES];
  int unsigned            falls       [            2];
  longint unsigned        bytes       [            2];

  low      = $test$plusargs("EDGE_LOW");
  end_code = low ? 0 : int'(NUM_CODES) - 1;
  wait_configured();
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    u_channel.set_skew(0, l, (l == EDGE_LATE_LANE) ? EDGE_LATE_SKEW_UI : $urandom_range(
                       EDGE_EARLY_SKEW_UI));
    u_channel.set_eye(0, l, low ? EDGE_CENTRE_LOW : EDGE_CENTRE_HIGH, EDGE_WIDTH);
    u_channel.set_mon_offset(0, l, 0);
  end
  wait_link_up();
  env.watch_stall = 1'b1;

  // Counters cleared, every lane on the copy nearer the range end
  for (int d = 0; d < 2; d++) begin
    link_clear_counters(d);
    move_read(d, moves, fails);
    falls[d] = env.st[d].link_falls;
  end
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    tb_check((u_channel.eye_centre(0, l) < int'(NUM_CODES) / 2) == low, $sformatf(
             "lane %0d trained on the copy at code %0d", l, u_channel.eye_centre(0, l)));
  end
  edge_worst   = 0;
  edge_outside = 0;
  edge_watch   = 1'b1;
  track_start(1'b0);
  track_read_lanes();

  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      // Drift to one code short of the due edge, one update there, and the
      // step over it
      wait_cycles(2_000);
      for (int l = 0; l < NUM_PHY_LANES; l++)
      u_channel.set_drift(0, l, EDGE_DRIFT_PERIOD, low ? -1 : 1);
      start = g_cycle;
      while (edge_gap() > EDGE_DUE_GAP + 1 && g_cycle - start < EDGE_DRIFT_LIMIT) @(posedge clk);
      for (int l = 0; l < NUM_PHY_LANES; l++) u_channel.set_drift(0, l, 0, 0);
      edge_wait_update();
      wait_cycles(EDGE_UPDATE_END);
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        u_channel.eye_pos[0][l] += low ? -1 : 1;
        u_channel.set_drift(0, l, EDGE_DRIFT_PERIOD, low ? -1 : 1);
      end
      tb_note($sformatf("eye edges %0d codes from the range end after an update", edge_gap()));

      // Drift until die B leaves the active state
      while (env.st[1].link_up && g_cycle - start < EDGE_DRIFT_LIMIT) @(posedge clk);
      fell       = !env.st[1].link_up;
      retrain_at = g_cycle;
      tb_check(fell, $sformatf("die 1 still active %0d cycles into the drift", EDGE_DRIFT_LIMIT));

      // Eye edges at the retrain, and the copy of each lane once a move cut
      // short has returned its data code
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        edge_at[l] = u_channel.eye_centre(0, l) + (low ? -EDGE_HALF : EDGE_HALF);
      end
      wait_cycles(EDGE_SETTLE_CYCLES);
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        moved[l] = (u_channel.data_code_of(0, l) < int'(NUM_CODES) / 2) != low;
        u_channel.set_drift(0, l, 0, 0);
      end
      edge_watch = 1'b0;
      track_stop();
      check_retrain_cause(1, CAUSE_EYE_EDGE, "in the retrain");

      // Moved lanes form a run from lane 0, and a waiting lane hit the end
      moved_count = 0;
      prefix      = 1'b1;
      outer_edge  = low ? int'(NUM_CODES) : -1;
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        if (moved[l]) begin
          if (l != moved_count) prefix = 1'b0;
          moved_count++;
        end else if (low ? (edge_at[l] < outer_edge) : (edge_at[l] > outer_edge)) begin
          outer_edge = edge_at[l];
        end
      end
      $display("RESULT eye_edge: retrain %0d cycles into the drift, %0d lanes moved, %s %0d",
               retrain_at - start, moved_count, "outermost waiting edge", outer_edge);
      tb_check(prefix, "the moved lanes are not lanes 0 upwards in order");
      tb_check(moved_count >= EDGE_MOVES_MIN && moved_count <= EDGE_MOVES_MAX, $sformatf(
               "%0d lanes moved before the retrain, expected %0d to %0d",
               moved_count,
               EDGE_MOVES_MIN,
               EDGE_MOVES_MAX
               ));
      tb_check(low ? (outer_edge <= end_code) : (outer_edge >= end_code), $sformatf(
               "retrain with no waiting lane at code %0d, outermost edge %0d", end_code, outer_edge
               ));

      // Every move's jump in a move slot of the update period
      jumps = track_check_jumps(1, "eye_edge");
      tb_check(jumps == moved_count, $sformatf(
               "%0d copy jumps of die 1's data codes for %0d lanes moved", jumps, moved_count));

      // Back to the active state
      wait_state(1, 1'b1, EDGE_RETURN_LIMIT, reached, data);
      tb_check(reached, "die 1 did not return to the active state after the retrain");
      wait_state(0, 1'b1, EDGE_RETURN_LIMIT, reached, data);
      tb_check(reached, "die 0 did not return to the active state after the retrain");
      $display("RESULT eye_edge: active again %0d cycles after the retrain", g_cycle - retrain_at);
      check_retrain_cause(1, CAUSE_EYE_EDGE, "after the retrain");
      check_retrain_cause(0, CAUSE_PARTNER, "after the partner's retrain");

      // Completed moves against the copies seen on the lanes
      move_read(1, moves, fails);
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        tb_check(moves[l] == (moved[l] ? 1 : 0) && fails[l] == 0, $sformatf(
                 "die 1 lane %0d: LANE_MOVE reads %0d moves and %0d failed, lane %s",
                 l,
                 moves[l],
                 fails[l],
                 moved[l] ? "moved" : "did not move"
                 ));
      end

      // One retrain, no link-down and no corrupted flit
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_RETRAIN, data);
        tb_check(data == 1, $sformatf("die %0d: RETRAIN reads %0d, expected 1", d, data));
        read_reg(d, REG_LINK_DOWN, data);
        tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d", d, data));
        read_reg(d, REG_CRC_ERR, data);
        $display("RESULT eye_edge die %0d: %0d CRC errors", d, data);
        tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d", d, data));
        tb_check(env.st[d].link_falls == falls[d] + 1, $sformatf(
                 "die %0d: o_link_up fell %0d times", d, env.st[d].link_falls - falls[d]));
      end
      $display("RESULT eye_edge: worst data code error %0d, %0d lane cycles outside the eye",
               edge_worst, edge_outside);

      // Traffic flows again in both directions
      for (int d = 0; d < 2; d++) bytes[d] = user_bytes(d);
      wait_cycles(EDGE_TRAFFIC_CYCLES);
      for (int d = 0; d < 2; d++) begin
        tb_check(
            user_bytes(d) > bytes[d], $sformatf(
            "dir %0d: nothing delivered in %0d cycles after the retrain", d, EDGE_TRAFFIC_CYCLES));
      end
      gen_stop = 1'b1;
    end
  join
endtask
