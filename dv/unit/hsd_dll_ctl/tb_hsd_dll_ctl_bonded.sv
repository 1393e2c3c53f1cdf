// ============================================================================
// tb_hsd_dll_ctl_bonded.sv : eye training and moves of two modules
// ============================================================================

module tb_hsd_dll_ctl_bonded;
  import hsd_pkg::*;
  import hsd_dll_ctl_pkg::limit_t;

  localparam int unsigned NUM_MODULES = 2;
  localparam int unsigned NUM_LANES = NUM_MODULES * NUM_PHY_LANES;
  localparam int unsigned SUB = 16;
  localparam int unsigned UI_SUB = CODES_PER_UI * SUB;
  localparam int unsigned HIST = CODE_LATENCY + 1;
  localparam int unsigned TRAIN_BOUND = 24_000;
  localparam int unsigned DUE_BOUND = 60_000;
  localparam int unsigned CENTRE_LIMIT = 2;
  localparam int unsigned DRIFT_CYCLES = 2048;
  localparam int unsigned WATCHDOG = 200_000;

  // Move timing, counted from the first cycle with o_move_active high
  localparam int unsigned SWITCH_CYCLE = 426;
  localparam int unsigned RETURN_CYCLE = 506;
  localparam int unsigned MOVE_LENGTH = 507;
  localparam int unsigned ROOM_FAIL_LENGTH = 2;
  localparam int unsigned START_DELAY = 3;
  localparam int unsigned BAR_WATCH = 3000;

  // Tracking updates, counted from the first cycle with o_sweep_done high:
  // cycle 0 of the first in D + 513 and of each later one 4,096 cycles after
  // the last, each occupying its cycles -2 to 354. A move starts no later
  // than the cycle of an update from which even the longest move (519
  // cycles) ends before the next update occupies a cycle.
  localparam int unsigned UPDATE_FIRST = 513;
  localparam int unsigned UPDATE_PERIOD = 4096;
  localparam int unsigned UPDATE_BEFORE = 2;
  localparam int unsigned UPDATE_LAST = 354;
  localparam int unsigned MOVE_LONGEST = 519;
  localparam int unsigned MOVE_LAST_START = UPDATE_PERIOD - UPDATE_BEFORE - MOVE_LONGEST;
  localparam int unsigned MOVE_FIRST_START = UPDATE_LAST + 1 + START_DELAY;
  localparam int unsigned QUEUE_LANES = 9;
  localparam int unsigned QUEUE_PER_PERIOD = 7;
  localparam int unsigned END_BOUND = 40_000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n;
  phy_words_t [NUM_MODULES-1:0] rx_word;
  phy_mask_t  [NUM_MODULES-1:0] rx_valid;
  phy_words_t [NUM_MODULES-1:0] mon_word;
  phy_codes_t [NUM_MODULES-1:0] data_code;
  phy_codes_t [NUM_MODULES-1:0] mon_code;
  code_t                        min_width;
  limit_t                       mismatch_limit;
  phy_mask_t  [NUM_MODULES-1:0] lane_enable;
  logic                         sweep_start;
  logic                         sweep_done;
  phy_mask_t  [NUM_MODULES-1:0] lane_pass;
  logic                         track_en;
  phy_mask_t  [NUM_MODULES-1:0] rx_good;
  logic                         retrain_req;
  phy_codes_t [NUM_MODULES-1:0] eye_lo;
  phy_codes_t [NUM_MODULES-1:0] eye_hi;
  logic                         retrain_move;
  phy_mask_t  [NUM_MODULES-1:0] move_done;
  phy_mask_t  [NUM_MODULES-1:0] move_fail;
  logic       [NUM_MODULES-1:0] move_active;
  lane_idx_t  [NUM_MODULES-1:0] move_lane;
  logic       [NUM_MODULES-1:0] move_down;
  logic       [NUM_MODULES-1:0] move_to_mon;
  logic       [NUM_MODULES-1:0] move_to_data;
  logic       [NUM_MODULES-1:0] move_commit;
  phy_mask_t  [NUM_MODULES-1:0] room_down;
  phy_mask_t  [NUM_MODULES-1:0] room_up;
  logic                         pm_idle;
  logic                         pm_catch_up;
  logic                         move_hold;
  logic                         move_urgent;

  always #5 clk = !clk;

  hsd_dll_ctl #(
      .NUM_MODULES(NUM_MODULES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rx_word       (rx_word),
      .i_rx_valid      (rx_valid),
      .i_mon_word      (mon_word),
      .o_data_code     (data_code),
      .o_mon_code      (mon_code),
      .i_min_width     (min_width),
      .i_mismatch_limit(mismatch_limit),
      .i_lane_enable   (lane_enable),
      .i_sweep_start   (sweep_start),
      .o_sweep_done    (sweep_done),
      .o_lane_pass     (lane_pass),
      .i_track_en      (track_en),
      .i_rx_good       (rx_good),
      .o_retrain_req   (retrain_req),
      .o_eye_lo        (eye_lo),
      .o_eye_hi        (eye_hi),
      .o_retrain_move  (retrain_move),
      .o_move_done     (move_done),
      .o_move_fail     (move_fail),
      .o_move_active   (move_active),
      .o_move_lane     (move_lane),
      .o_move_down     (move_down),
      .o_move_to_mon   (move_to_mon),
      .o_move_to_data  (move_to_data),
      .o_move_commit   (move_commit),
      .i_move_room_down(room_down),
      .i_move_room_up  (room_up),
      .i_pm_idle       (pm_idle),
      .i_pm_catch_up   (pm_catch_up),
      .o_move_hold     (move_hold),
      .o_move_urgent   (move_urgent)
  );

  // ==========================================================================
  // PHY model
  // ==========================================================================
  // Positions are in 1/SUB of a code. A sampler at code k is inside copy n of
  // the eye when |k - (centre + 64n)| <= width/2 - 1, and then takes bit
  // (32t + i + n) of the lane's stream as bit i of word t. Outside every copy
  // it returns random bits.

  class lane_model;
    int    centre;
    int    width;
    int    mon_offset;
    int    latency;
    int    drift_dir;
    int    drift_timer;
    code_t data_hist[HIST];
    code_t mon_hist [HIST];
    lfsr_t lfsr;
    word_t stream   [   3];

    function new(input int p);
      lfsr        = lfsr_seed(lane_idx_t'(p % NUM_PHY_LANES));
      drift_dir   = 0;
      drift_timer = 0;
      for (int h = 0; h < HIST; h++) begin
        data_hist[h] = '0;
        mon_hist[h]  = '0;
      end
      for (int s = 0; s < 3; s++) stream[s] = $urandom();
    endfunction

    function automatic bit in_eye(input int code, output int copy);
      int k_sub;
      int d;
      k_sub = code * SUB;
      d     = k_sub - centre;
      copy  = (d >= 0) ? (d + UI_SUB / 2) / UI_SUB : -((-d + UI_SUB / 2 - 1) / UI_SUB);
      d     = k_sub - (centre + copy * UI_SUB);
      if (d < 0) d = -d;
      return (2 * d <= SUB * width - 2 * SUB);
    endfunction

    function automatic word_t sample_word(input int code);
      int          copy;
      logic [95:0] bits;
      if (!in_eye(code, copy)) return $urandom();
      bits = {stream[2], stream[1], stream[0]};
      return bits[32+copy+:32];
    endfunction

    function automatic void step(input code_t data_out, input code_t mon_out, input bit prbs,
                                 output word_t data_word, output word_t mon_word_out);
      int mon_eff;
      stream[0] = stream[1];
      stream[1] = stream[2];
      if (prbs) begin
        stream[2] = lfsr_word(lfsr);
        lfsr      = lfsr_next(lfsr);
      end else begin
        stream[2] = $urandom();
      end
      if (drift_dir != 0) begin
        drift_timer++;
        if (drift_timer >= DRIFT_CYCLES / SUB) begin
          drift_timer = 0;
          centre += drift_dir;
        end
      end
      for (int h = HIST - 1; h > 0; h--) begin
        data_hist[h] = data_hist[h-1];
        mon_hist[h]  = mon_hist[h-1];
      end
      data_hist[0] = data_out;
      mon_hist[0]  = mon_out;
      mon_eff      = int'(mon_hist[latency]) + mon_offset;
      data_word    = sample_word(int'(data_hist[latency]));
      if (mon_eff < 0 || mon_eff > 127) mon_word_out = $urandom();
      else mon_word_out = sample_word(mon_eff);
    endfunction
  endclass

  lane_model   lanes     [NUM_LANES];
  bit          prbs_mode;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  task automatic phy_step();
    for (int p = 0; p < NUM_LANES; p++) begin
      word_t d;
      word_t m;
      lanes[p].step(data_code[p/NUM_PHY_LANES][p%NUM_PHY_LANES],
                    mon_code[p/NUM_PHY_LANES][p%NUM_PHY_LANES], prbs_mode, d, m);
      rx_word[p/NUM_PHY_LANES][p%NUM_PHY_LANES]  = d;
      mon_word[p/NUM_PHY_LANES][p%NUM_PHY_LANES] = m;
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Move monitor
  // ==========================================================================
  // Every move of each module is logged with its start, lane, direction and
  // the cycles of its pulses, relative to the start.

  typedef struct {
    int unsigned start;
    int          lane;
    bit          down;
    int          switch_at;
    int          return_at;
    bit          commit;
    int          length;
    int          done_lane;
    int          fail_lane;
  } move_log_t;

  move_log_t   moves           [NUM_MODULES] [$];
  bit          was_active      [NUM_MODULES];
  int unsigned last_end        [NUM_MODULES];
  int          last_commit     [NUM_MODULES];
  int unsigned overlap_cycles;
  int unsigned retrain_cycles  [          $];
  bit          retrain_was_move[          $];
  bit          hold_check;
  bit          prev_any_active;

  longint      done_cycle = -1;

  function automatic bit update_busy(input longint c);
    longint offset;
    if (done_cycle < 0) return 1'b0;
    offset = c - (done_cycle + UPDATE_FIRST) + UPDATE_BEFORE;
    return offset >= 0 && offset % UPDATE_PERIOD <= UPDATE_BEFORE + UPDATE_LAST;
  endfunction

  // Cycle of the update period, from cycle 0 of the last update, or -1
  // before the first update
  function automatic longint update_cycle(input longint c);
    longint offset;
    if (done_cycle < 0) return -1;
    offset = c - (done_cycle + UPDATE_FIRST);
    return (offset < 0) ? -1 : offset % UPDATE_PERIOD;
  endfunction

  // A move starts once its module has been free of moves and updates for
  // START_DELAY cycles, no later than MOVE_LAST_START of an update
  function automatic longint next_start(input longint free_from);
    longint start;
    bit     busy;
    start = free_from + START_DELAY - 1;
    do begin
      start++;
      busy = update_cycle(start) < 0 || update_cycle(start) > MOVE_LAST_START;
      for (int c = 1; c <= START_DELAY; c++) busy |= update_busy(start - c);
    end while (busy);
    return start;
  endfunction

  function automatic int one_lane(input phy_mask_t mask);
    if (!$onehot(mask)) return -2;
    for (int l = 0; l < NUM_PHY_LANES; l++) if (mask[l]) return l;
    return -2;
  endfunction

  // Every update runs clear of moves, and every lane in use takes part: its
  // monitor leaves the park for the first walk step in cycle 0
  phy_codes_t  [NUM_MODULES-1:0] mon_before;
  int unsigned                   update_checks;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && done_cycle >= 0) begin
      checks++;
      if (update_busy(cycle) && move_active != '0) begin
        int phase;
        phase = int'(update_cycle(cycle + UPDATE_BEFORE)) - int'(UPDATE_BEFORE);
        fail($sformatf("move active in cycle %0d of an update", phase));
      end
      if (update_cycle(cycle) == 0) begin
        update_checks++;
        for (int p = 0; p < NUM_LANES; p++) begin
          int m;
          int l;
          m = p / NUM_PHY_LANES;
          l = p % NUM_PHY_LANES;
          if (rx_good[m][l] && mon_code[m][l] == mon_before[m][l]) begin
            fail($sformatf("module %0d lane %0d sat out the update", m, l));
          end
        end
      end
    end
    mon_before = mon_code;
  end

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (sweep_done && done_cycle < 0) done_cycle = cycle;
      if (&move_active) overlap_cycles++;
      if (retrain_req) begin
        retrain_cycles.push_back(cycle);
        retrain_was_move.push_back(retrain_move);
      end
      if (hold_check && prev_any_active && move_hold !== 1'b1) begin
        fail("own HOLD low in the cycle after a move cycle");
      end
      prev_any_active = |move_active;
      for (int m = 0; m < NUM_MODULES; m++) begin
        int n;
        n = moves[m].size() - 1;
        if (move_active[m] && !was_active[m]) begin
          move_log_t entry;
          entry.start     = cycle;
          entry.lane      = int'(move_lane[m]);
          entry.down      = move_down[m];
          entry.switch_at = -1;
          entry.return_at = -1;
          entry.commit    = 1'b0;
          entry.length    = -1;
          entry.done_lane = -1;
          entry.fail_lane = -1;
          moves[m].push_back(entry);
          n++;
          if (n > 0 && cycle != next_start(last_end[m])) begin
            fail($sformatf(
                 "module %0d: move started in cycle %0d, the last one ended in %0d, %0d expected",
                 m,
                 cycle,
                 last_end[m],
                 next_start(
                     last_end[m]
                 )
                 ));
          end
        end
        if (n >= 0) begin
          if (move_to_mon[m]) moves[m][n].switch_at = int'(cycle - moves[m][n].start);
          if (move_to_data[m]) begin
            moves[m][n].return_at = int'(cycle - moves[m][n].start);
            moves[m][n].commit    = move_commit[m];
            if (move_commit[m]) begin
              if (last_commit[m] >= 0 && int'(cycle) - last_commit[m] < 12) begin
                fail($sformatf(
                     "module %0d: committed returns %0d cycles apart",
                     m,
                     int'(cycle) - last_commit[m]
                     ));
              end
              last_commit[m] = int'(cycle);
            end
          end
          if (!move_active[m] && was_active[m]) begin
            moves[m][n].length = int'(cycle - moves[m][n].start);
            last_end[m]        = cycle;
          end
          if (move_done[m] != '0) moves[m][n].done_lane = one_lane(move_done[m]);
          if (move_fail[m] != '0) moves[m][n].fail_lane = one_lane(move_fail[m]);
          if (move_active[m] && was_active[m] && int'(move_lane[m]) != moves[m][n].lane) begin
            fail($sformatf("module %0d: move lane changed during the move", m));
          end
        end
        if ((move_done[m] != '0 || move_fail[m] != '0) && (move_active[m] || !was_active[m])) begin
          fail($sformatf("module %0d: move pulse outside the first cycle after the move", m));
        end
        was_active[m] = move_active[m];
      end
    end
  end

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // Two lanes of each module carry the same eye and drift towards the near
  // end of their trained copy, so all four fall due in one update. Every other
  // lane sits still, centred on its copy. In mode bar, module 1 has no aligner
  // room for its lanes. In mode unused, the first drifting lane of module 1 is
  // outside the good set, has no aligner room and drifts on to its range end.
  // In mode queue, QUEUE_LANES lanes of each module drift, more than move in
  // one update period.

  string mode = "moves";
  string direction = "down";
  int    first_lane         [NUM_MODULES];
  int    second_lane        [NUM_MODULES];
  int    queue              [NUM_MODULES] [$];
  int    drift_dir;
  int    eye_centre;
  int    eye_mon_offset;
  int    eye_latency;

  task automatic run_cycles(input int unsigned n);
    repeat (n) begin
      @(negedge clk);
      phy_step();
    end
  endtask

  function automatic bit drifting(input int m, input int l);
    if (mode == "queue") return l inside {queue[m]};
    return l == first_lane[m] || l == second_lane[m];
  endfunction

  task automatic setup_lanes();
    // Centre near code 27 trains a copy near code 91, and near code 37 one
    // near code 37, so the drift ends in a move down or a move up
    eye_centre = (direction == "up" ? $urandom_range(38, 36) : $urandom_range(28, 26)) * SUB +
        $urandom_range(SUB - 1);
    eye_mon_offset = $urandom_range(4) - 2;
    eye_latency = $urandom_range(CODE_LATENCY, 1);
    for (int m = 0; m < NUM_MODULES; m++) begin
      first_lane[m]  = $urandom_range(NUM_PHY_LANES - 2);
      second_lane[m] = $urandom_range(NUM_PHY_LANES - 1, first_lane[m] + 1);
      if (mode == "queue") begin
        int order[NUM_PHY_LANES];
        foreach (order[l]) order[l] = l;
        order.shuffle();
        for (int k = 0; k < QUEUE_LANES; k++) queue[m].push_back(order[k]);
        queue[m].sort();
        first_lane[m]  = queue[m][0];
        second_lane[m] = queue[m][1];
      end
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        lane_model lane;
        lane = lanes[m*NUM_PHY_LANES+l];
        if (drifting(m, l)) begin
          lane.width      = 46;
          lane.centre     = eye_centre;
          lane.mon_offset = eye_mon_offset;
          lane.latency    = eye_latency;
        end else begin
          // Copy centred within 4 codes of code 64, far from both ends
          lane.width      = $urandom_range(40, 20);
          lane.centre     = $urandom_range(67, 61) * SUB + $urandom_range(SUB - 1);
          lane.mon_offset = $urandom_range(8) - 4;
          lane.latency    = $urandom_range(CODE_LATENCY, 1);
        end
      end
      if (mode == "queue") begin
        string names;
        names = "";
        foreach (queue[m][k]) names = {names, $sformatf(" %0d", queue[m][k])};
        $display("module %0d: lanes%s drift", m, names);
      end else begin
        $display("module %0d: lanes %0d and %0d drift", m, first_lane[m], second_lane[m]);
      end
    end
  endtask

  // The sweep trains every lane of both modules near the centre of a copy
  task automatic train();
    int unsigned waited;
    prbs_mode = 1'b1;
    @(negedge clk);
    sweep_start = 1'b1;
    phy_step();
    @(negedge clk);
    sweep_start = 1'b0;
    phy_step();
    waited = 2;
    while (!sweep_done && waited < TRAIN_BOUND) begin
      run_cycles(1);
      waited++;
    end
    checks++;
    if (!sweep_done) begin
      fail($sformatf("sweep not done after %0d cycles", TRAIN_BOUND));
      return;
    end
    $display("cycle %0d: sweep done after %0d cycles", cycle, waited);
    run_cycles(CODE_LATENCY + 1);
    for (int p = 0; p < NUM_LANES; p++) begin
      int m;
      int l;
      int copy;
      int offset;
      m = p / NUM_PHY_LANES;
      l = p % NUM_PHY_LANES;
      checks += 2;
      if (!lane_pass[m][l]) fail($sformatf("module %0d lane %0d: did not pass", m, l));
      if (!lanes[p].in_eye(int'(data_code[m][l]), copy)) begin
        fail($sformatf("module %0d lane %0d: data code %0d outside the eye", m, l, data_code[m][l]
             ));
      end else begin
        offset = int'(data_code[m][l]) * SUB - (lanes[p].centre + copy * UI_SUB);
        if (offset < 0) offset = -offset;
        if (offset > CENTRE_LIMIT * SUB) begin
          fail($sformatf(
               "module %0d lane %0d: data code %0d is %0.2f codes off centre",
               m,
               l,
               data_code[m][l],
               real'(offset) / SUB
               ));
        end
      end
    end
  endtask

  // A lane whose data code is in the upper half drifts up and moves down
  task automatic start_drift();
    int code;
    code = int'(data_code[0][first_lane[0]]);
    drift_dir = (code >= CODES_PER_UI) ? 1 : -1;
    checks++;
    if ((drift_dir > 0) != (direction == "down")) begin
      fail($sformatf("trained at code %0d, so no move %s follows", code, direction));
    end
    for (int m = 0; m < NUM_MODULES; m++) begin
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        checks++;
        if (drifting(m, l) && int'(data_code[m][l]) != code) begin
          fail($sformatf(
               "module %0d lane %0d: trained at %0d, the other drifting lanes at %0d",
               m,
               l,
               data_code[m][l],
               code
               ));
        end
        if (drifting(m, l)) lanes[m*NUM_PHY_LANES+l].drift_dir = drift_dir;
      end
    end
  endtask

  task automatic stop_drift();
    for (int p = 0; p < NUM_LANES; p++) lanes[p].drift_dir = 0;
  endtask

  // Expected outcome of one logged move, by the Eye-copy move section
  task automatic check_move(input int m, input int k, input int lane, input bit completes);
    move_log_t entry;
    checks++;
    if (moves[m].size() <= k) begin
      fail($sformatf("module %0d: move %0d never started", m, k));
      return;
    end
    entry = moves[m][k];
    checks += 4;
    if (entry.lane != lane) begin
      fail($sformatf("module %0d move %0d: lane %0d, expected lane %0d", m, k, entry.lane, lane));
    end
    if (entry.down != (drift_dir > 0)) begin
      fail($sformatf("module %0d move %0d: direction down=%0b", m, k, entry.down));
    end
    if (completes) begin
      if (entry.length != MOVE_LENGTH || entry.switch_at != SWITCH_CYCLE ||
          entry.return_at != RETURN_CYCLE || !entry.commit) begin
        fail($sformatf(
             "module %0d move %0d: length %0d, switch %0d, return %0d commit %0b",
             m,
             k,
             entry.length,
             entry.switch_at,
             entry.return_at,
             entry.commit
             ));
      end
      if (entry.done_lane != lane || entry.fail_lane != -1) begin
        fail($sformatf(
             "module %0d move %0d: done lane %0d, fail lane %0d",
             m,
             k,
             entry.done_lane,
             entry.fail_lane
             ));
      end
    end else begin
      if (entry.length != ROOM_FAIL_LENGTH || entry.switch_at != -1 || entry.return_at != -1) begin
        fail($sformatf("module %0d move %0d: failed move lasted %0d cycles", m, k, entry.length));
      end
      if (entry.fail_lane != lane || entry.done_lane != -1) begin
        fail($sformatf(
             "module %0d move %0d: fail lane %0d, done lane %0d",
             m,
             k,
             entry.fail_lane,
             entry.done_lane
             ));
      end
    end
  endtask

  // Module 0 moves both of its lanes and module 1 only the lane in use. The
  // lane out of use then sits at its range end for a whole update period
  // without a retrain request, a move or own HOLD.
  task automatic run_unused();
    int          unused;
    int          end_code;
    int          copy;
    int unsigned waited;
    int unsigned end_cycles;
    unused = NUM_PHY_LANES + first_lane[1];
    end_code = (drift_dir > 0) ? NUM_CODES - 1 : 0;
    lanes[unused].drift_dir = drift_dir;
    run_cycles(2 * UPDATE_PERIOD + 100);
    check_move(0, 0, first_lane[0], 1'b1);
    check_move(0, 1, second_lane[0], 1'b1);
    check_move(1, 0, second_lane[1], 1'b1);
    waited     = 0;
    end_cycles = 0;
    while (end_cycles < UPDATE_PERIOD + 1000 && waited < END_BOUND) begin
      run_cycles(1);
      waited++;
      if (lanes[unused].in_eye(end_code, copy)) end_cycles++;
      checks++;
      if (move_hold !== 1'b0) fail("own HOLD high with only a lane out of use near its end");
    end
    checks += 4;
    if (end_cycles < UPDATE_PERIOD + 1000) begin
      fail($sformatf(
           "module 1 lane %0d at its range end for %0d cycles only", first_lane[1], end_cycles));
    end
    if (moves[0].size() != 2 || moves[1].size() != 1) begin
      fail($sformatf("%0d and %0d moves, 2 and 1 expected", moves[0].size(), moves[1].size()));
    end
    if (retrain_cycles.size() != 0) begin
      fail($sformatf("retrain request in cycle %0d", retrain_cycles[0]));
    end
    if (move_urgent !== 1'b0) fail("urgent HOLD high after the moves");
    $display("module 1 lane %0d out of use, at its range end for %0d cycles", first_lane[1],
             end_cycles);
  endtask

  // Each module moves its queue in lane order, QUEUE_PER_PERIOD lanes from
  // cycle MOVE_FIRST_START of the update that finds them due and the rest
  // from that cycle of the next update, at the same time as the other module
  task automatic run_queue();
    run_cycles(2 * UPDATE_PERIOD + 100);
    for (int m = 0; m < NUM_MODULES; m++) begin
      checks += 2;
      if (moves[m].size() != QUEUE_LANES) begin
        fail($sformatf("module %0d: %0d moves, %0d expected", m, moves[m].size(), QUEUE_LANES));
        continue;
      end
      if (update_cycle(moves[m][0].start) != MOVE_FIRST_START) begin
        fail($sformatf(
             "module %0d: first move in cycle %0d of an update", m, update_cycle(moves[m][0].start)
             ));
      end
      for (int k = 0; k < QUEUE_LANES; k++) begin
        longint expected;
        longint phase;
        check_move(m, k, queue[m][k], 1'b1);
        phase = update_cycle(moves[m][k].start);
        expected = moves[m][0].start + (k / QUEUE_PER_PERIOD) * UPDATE_PERIOD +
            (k % QUEUE_PER_PERIOD) * (MOVE_LENGTH + START_DELAY);
        checks += 2;
        if (moves[m][k].start != expected) begin
          fail($sformatf(
               "module %0d move %0d: started in cycle %0d (%0d of an update), %0d expected",
               m,
               k,
               moves[m][k].start,
               phase,
               expected
               ));
        end
        if (moves[m][k].start != moves[0][k].start)
          fail($sformatf("module %0d move %0d late", m, k));
      end
      $display("module %0d: queue of %0d moves, the eighth in cycle %0d of the next update", m,
               moves[m].size(), update_cycle(moves[m][QUEUE_PER_PERIOD].start));
    end
    checks += 3;
    if (update_checks < 3) fail($sformatf("%0d updates checked", update_checks));
    if (retrain_cycles.size() != 0) fail("retrain request during the moves");
    if (move_hold !== 1'b0) fail("own HOLD high with no lane due and no move");
  endtask

  task automatic run_moves();
    int unsigned waited;
    waited = 0;
    while (moves[0].size() == 0 && moves[1].size() == 0 && waited < DUE_BOUND && errors == 0) begin
      run_cycles(1);
      waited++;
    end
    checks++;
    if (moves[0].size() == 0 && moves[1].size() == 0) begin
      fail($sformatf("no move within %0d cycles of drift", DUE_BOUND));
      return;
    end
    stop_drift();
    $display("cycle %0d: first move started", cycle);
    if (mode == "unused") begin
      run_unused();
    end else if (mode == "queue") begin
      run_queue();
    end else if (mode == "moves") begin
      run_cycles(2 * UPDATE_PERIOD + 100);
      checks += 3;
      for (int m = 0; m < NUM_MODULES; m++) begin
        check_move(m, 0, first_lane[m], 1'b1);
        check_move(m, 1, second_lane[m], 1'b1);
        if (moves[m].size() != 2) fail($sformatf("module %0d: %0d moves", m, moves[m].size()));
      end
      if (moves[0][0].start != moves[1][0].start) begin
        fail($sformatf(
             "first moves started in cycles %0d and %0d", moves[0][0].start, moves[1][0].start));
      end
      if (overlap_cycles < 2 * MOVE_LENGTH) begin
        fail($sformatf("two moves ran at once for %0d cycles only", overlap_cycles));
      end
      if (retrain_cycles.size() != 0) fail("retrain request during the moves");
      checks++;
      if (move_hold !== 1'b0) fail("own HOLD high with no lane due and no move");
    end else begin
      // The failed move of module 1 requests a retrain, which bars every later
      // start in both modules while module 0 finishes the move it began.
      run_cycles(MOVE_LENGTH + BAR_WATCH);
      check_move(0, 0, first_lane[0], 1'b1);
      check_move(1, 0, first_lane[1], 1'b0);
      checks += 4;
      if (moves[0].size() != 1 || moves[1].size() != 1) begin
        fail($sformatf(
             "%0d and %0d moves after a retrain request, 1 each expected",
             moves[0].size(),
             moves[1].size()
             ));
      end
      if (retrain_cycles.size() != 1) begin
        fail($sformatf("%0d retrain requests, 1 expected", retrain_cycles.size()));
      end else if (retrain_cycles[0] != moves[1][0].start + ROOM_FAIL_LENGTH + 1 ||
                   !retrain_was_move[0]) begin
        fail($sformatf(
             "retrain request in cycle %0d, move cause %0b", retrain_cycles[0], retrain_was_move[0]
             ));
      end
      if (move_hold !== 1'b1) fail("own HOLD low while due lanes wait for the retrain");
    end
  endtask

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("direction=%s", direction));
    cycle          = 0;
    errors         = 0;
    checks         = 0;
    overlap_cycles = 0;
    hold_check     = 1'b0;
    for (int p = 0; p < NUM_LANES; p++) lanes[p] = new(p);
    for (int m = 0; m < NUM_MODULES; m++) begin
      was_active[m]  = 1'b0;
      last_end[m]    = 0;
      last_commit[m] = -1;
    end
    setup_lanes();
    rst_n          = 1'b0;
    sweep_start    = 1'b0;
    track_en       = 1'b0;
    rx_good        = '1;
    pm_idle        = 1'b0;
    pm_catch_up    = 1'b0;
    min_width      = code_t'(8);
    mismatch_limit = '0;
    prbs_mode      = 1'b1;
    lane_enable    = '1;
    rx_valid       = '1;
    room_down      = '1;
    room_up        = '1;
    if (mode == "bar") begin
      room_down[1] = '0;
      room_up[1]   = '0;
    end
    run_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    phy_step();
    train();
    if (mode == "unused") begin
      rx_good[1][first_lane[1]]   = 1'b0;
      room_down[1][first_lane[1]] = 1'b0;
      room_up[1][first_lane[1]]   = 1'b0;
    end
    if (errors == 0) begin
      prbs_mode = 1'b0;
      @(negedge clk);
      track_en = 1'b1;
      phy_step();
      hold_check = 1'b1;
      start_drift();
      run_moves();
    end
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
