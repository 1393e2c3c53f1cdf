// ============================================================================
// tb_hsd_align_bonded.sv : two-module deskew testbench with bit-level skew
// ============================================================================

module tb_hsd_align_bonded;
  import hsd_pkg::*;

  localparam int unsigned NUM_MODULES = 2;
  localparam int unsigned NUM_LANES = NUM_MODULES * NUM_PHY_LANES;
  localparam int unsigned WATCHDOG = 100_000;
  localparam int unsigned LATENCY = 6;
  localparam int unsigned HIST_WORDS = 40;
  localparam int unsigned TX_HIST = 128;
  localparam int unsigned MODULE_RANGE = 16;
  localparam int unsigned DONE_BOUND = 216;
  localparam int unsigned LEFT_OUT_BOUND = 400;
  localparam int unsigned SKEW_W = 12;

  typedef logic [NUM_LANES-1:0] lane_mask_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n;
  phy_words_t [NUM_MODULES-1:0] rx_word;
  phy_mask_t  [NUM_MODULES-1:0] rx_valid;
  logic                         search;
  phy_mask_t  [NUM_MODULES-1:0] lane_enable;
  phy_mask_t  [NUM_MODULES-1:0] lane_locked;
  phy_mask_t  [NUM_MODULES-1:0] lane_deskewed;
  logic                         done;
  logic       [     SKEW_W-1:0] module_skew;
  logic                         module_skew_valid;
  logic                         modules_apart;
  logic                         modules_in_range;
  phy_words_t [NUM_MODULES-1:0] out_word;
  phy_mask_t  [NUM_MODULES-1:0] out_marker;
  phy_mask_t  [NUM_MODULES-1:0] out_valid;
  phy_words_t [NUM_MODULES-1:0] mon_word;
  logic       [NUM_MODULES-1:0] move_active;
  lane_idx_t  [NUM_MODULES-1:0] move_lane;
  logic       [NUM_MODULES-1:0] move_down;
  logic       [NUM_MODULES-1:0] move_to_mon;
  logic       [NUM_MODULES-1:0] move_to_data;
  logic       [NUM_MODULES-1:0] move_commit;
  phy_mask_t  [NUM_MODULES-1:0] room_down;
  phy_mask_t  [NUM_MODULES-1:0] room_up;
  logic                         exit_comma;
  logic                         exit_framed;
  logic                         exit_marker;
  logic                         exit_offset_err;
  logic                         pm_idle;
  logic                         pm_wake;
  phy_mask_t  [NUM_MODULES-1:0] pm_lanes;

  always #5 clk = !clk;

  hsd_align #(
      .NUM_MODULES(NUM_MODULES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_test_enable      (1'b0),
      .i_rx_word          (rx_word),
      .i_rx_valid         (rx_valid),
      .i_search           (search),
      .i_lane_enable      (lane_enable),
      .o_lane_locked      (lane_locked),
      .o_lane_deskewed    (lane_deskewed),
      .o_done             (done),
      .o_module_skew      (module_skew),
      .o_module_skew_valid(module_skew_valid),
      .o_modules_apart    (modules_apart),
      .o_modules_in_range (modules_in_range),
      .o_word             (out_word),
      .o_marker           (out_marker),
      .o_valid            (out_valid),
      .i_mon_word         (mon_word),
      .i_move_active      (move_active),
      .i_move_lane        (move_lane),
      .i_move_down        (move_down),
      .i_move_to_mon      (move_to_mon),
      .i_move_to_data     (move_to_data),
      .i_move_commit      (move_commit),
      .o_move_room_down   (room_down),
      .o_move_room_up     (room_up),
      .i_pm_idle          (pm_idle),
      .i_pm_gate          (1'b0),
      .i_pm_wake          (pm_wake),
      .i_pm_lanes         (pm_lanes),
      .o_exit_comma       (exit_comma),
      .o_exit_framed      (exit_framed),
      .o_exit_marker      (exit_marker),
      .o_exit_offset_err  (exit_offset_err)
  );

  // ==========================================================================
  // Transmitter and channel
  // ==========================================================================
  // Every lane sends in the same cycle. The channel delays the bit stream of
  // lane 18m + l by the module offset of m plus the lane's own skew, both in
  // bits, and the receiver cuts it into 32-bit words with bit 0 first.

  bit                                  training;
  bit                                  markers_off;
  bit                                  exit_mode;
  int unsigned                         exit_blocks = 3;
  int unsigned                         exit_pos;
  int unsigned                         exit_start;
  int unsigned                         exit_marker_sent;
  int unsigned                         tx_cycle;
  int unsigned                         block_word;
  logic        [   TBLOCK_COUNT_W-1:0] block_count;
  lfsr_t                               lfsr                 [NUM_LANES];
  logic        [HIST_WORDS*WORD_W-1:0] line                 [NUM_LANES];
  int unsigned                         skew                 [NUM_LANES];
  int                                  data_shift           [NUM_LANES];
  int                                  mon_shift            [NUM_LANES];
  lane_mask_t                          data_noise;
  lane_mask_t                          lost;
  lane_mask_t                          dead;
  int unsigned                         marker_per_cent = 10;
  word_t                               tx_hist              [NUM_LANES] [TX_HIST];
  bit                                  marker_hist          [  TX_HIST];
  bit                                  rxv_hist             [NUM_LANES] [TX_HIST];

  function automatic word_t next_tx_word(input int p, input bit marker);
    word_t w;
    if (exit_mode) begin
      if (exit_pos == exit_blocks * TBLOCK_WORDS) begin
        w = MARKER_WORD;
      end else if (exit_pos % TBLOCK_WORDS == 0) begin
        w = COMMA_WORD;
      end else if (exit_pos % TBLOCK_WORDS == 1) begin
        w = {
          TBLOCK_TAG,
          lane_idx_t'(p % NUM_PHY_LANES),
          TBLOCK_COUNT_W'(exit_blocks - 1 - exit_pos / TBLOCK_WORDS)
        };
      end else begin
        w       = lfsr_word(lfsr[p]);
        lfsr[p] = lfsr_next(lfsr[p]);
      end
    end else if (training) begin
      case (block_word)
        0: w = COMMA_WORD;
        1: w = {TBLOCK_TAG, lane_idx_t'(p % NUM_PHY_LANES), block_count};
        default: begin
          w       = lfsr_word(lfsr[p]);
          lfsr[p] = lfsr_next(lfsr[p]);
        end
      endcase
    end else begin
      w = marker ? MARKER_WORD : $urandom();
    end
    return w;
  endfunction

  task automatic channel_step();
    int unsigned now;
    bit          marker;
    now = tx_cycle % TX_HIST;
    if (exit_mode) begin
      if (exit_pos == 0) exit_start = tx_cycle;
      if (exit_pos == exit_blocks * TBLOCK_WORDS) exit_marker_sent = tx_cycle;
      marker = (exit_pos == exit_blocks * TBLOCK_WORDS);
    end else begin
      marker = !training && !markers_off && ($urandom_range(99) < marker_per_cent);
    end
    marker_hist[now] = marker;
    for (int p = 0; p < NUM_LANES; p++) begin
      int    m;
      int    l;
      word_t sent;
      m                = p / NUM_PHY_LANES;
      l                = p % NUM_PHY_LANES;
      sent             = next_tx_word(p, marker);
      tx_hist[p][now]  = sent;
      line[p]          = {sent, line[p][HIST_WORDS*WORD_W-1:WORD_W]};
      rx_valid[m][l]   = !lost[p];
      rxv_hist[p][now] = !lost[p];
      if (lost[p] || data_noise[p] || dead[p]) begin
        rx_word[m][l] = $urandom();
      end else begin
        rx_word[m][l] = line[p][(HIST_WORDS-1)*WORD_W-skew[p]-data_shift[p]+:WORD_W];
      end
      mon_word[m][l] = line[p][(HIST_WORDS-1)*WORD_W-skew[p]-mon_shift[p]+:WORD_W];
    end
    if (training) begin
      block_word = (block_word + 1) % TBLOCK_WORDS;
      if (block_word == 0) block_count++;
    end
    if (exit_mode) begin
      exit_pos++;
      if (exit_pos > exit_blocks * TBLOCK_WORDS) exit_mode = 1'b0;
    end
    tx_cycle++;
  endtask

  task automatic run_cycles(input int unsigned n);
    repeat (n) begin
      @(negedge clk);
      channel_step();
    end
  endtask

  // ==========================================================================
  // Expected outcome from the specification
  // ==========================================================================
  // The value of a lane is its arrival in whole words, and a module's value is
  // that of its latest kept lane. A word sent in cycle s shows on o_word
  // in cycle s + a + 5 + d + 1 + D, where a is the lane's arrival in words,
  // d its deskew delay and D its module delay.

  int unsigned errors;
  int unsigned word_checks;
  int unsigned marker_checks;
  int unsigned valid_checks;
  int unsigned module_offset;
  int unsigned later_module;
  int unsigned lane_skew_words;
  bit          offset31;
  bit          module_one_off;
  lane_mask_t  live;
  lane_mask_t  kept;
  int          late_lane = -1;
  int unsigned late_bits;
  int          early_lane = -1;
  int unsigned early_bits;
  int          dead_lane = -1;
  bit          check_words;
  int unsigned latency         [NUM_MODULES];
  int          expected_gap;
  bit          expected_valid;
  bit          expected_apart;
  int unsigned expected_delay  [NUM_MODULES];

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", tx_cycle, msg);
  endtask

  function automatic int unsigned module_value(input int m);
    int unsigned worst;
    worst = 0;
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      int p;
      p = m * NUM_PHY_LANES + l;
      if (kept[p] && skew[p] / WORD_W > worst) worst = skew[p] / WORD_W;
    end
    return worst;
  endfunction

  // Kept lanes of each module: each live lane is tried as the latest, from
  // lane 0, and the first largest set of live lanes of the module that
  // arrive 0 to 8 words before it is kept
  function automatic lane_mask_t kept_model();
    lane_mask_t result;
    result = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      lane_mask_t best;
      int         best_count;
      best       = '0;
      best_count = 0;
      for (int j = m * NUM_PHY_LANES; j < (m + 1) * NUM_PHY_LANES; j++) begin
        lane_mask_t window;
        window = '0;
        if (!live[j]) continue;
        for (int i = m * NUM_PHY_LANES; i < (m + 1) * NUM_PHY_LANES; i++) begin
          int lag;
          lag = int'(skew[j] / WORD_W) - int'(skew[i] / WORD_W);
          if (live[i] && lag >= 0 && lag <= 8) window[i] = 1'b1;
        end
        if ($countones(window) > best_count) begin
          best       = window;
          best_count = $countones(window);
        end
      end
      result |= best;
    end
    return result;
  endfunction

  task automatic expect_outcome();
    int value[NUM_MODULES];
    kept = kept_model();
    for (int m = 0; m < NUM_MODULES; m++) value[m] = int'(module_value(m));
    expected_valid = (kept[NUM_PHY_LANES-1:0] != '0) && (kept[NUM_LANES-1:NUM_PHY_LANES] != '0);
    expected_gap = expected_valid ? value[1] - value[0] : 0;
    expected_apart    = expected_valid && (expected_gap > int'(MODULE_RANGE) ||
                                           expected_gap < -int'(MODULE_RANGE));
    expected_delay[0] = (expected_valid && !expected_apart && expected_gap > 0) ? expected_gap : 0;
    expected_delay[1] = (expected_valid && !expected_apart && expected_gap < 0) ? -expected_gap : 0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      latency[m] = LATENCY + value[m] + expected_delay[m];
    end
    $display("module values %0d %0d: gap %0d, measured %0b, apart %0b, latency %0d %0d", value[0],
             value[1], expected_gap, expected_valid, expected_apart, latency[0], latency[1]);
    $display("kept lanes %h", kept);
  endtask

  // Lane skews: within each module from 0 to lane_skew_words words, with both
  // ends taken, plus a bit offset, and the later module moved by the offset
  task automatic choose_skews();
    for (int m = 0; m < NUM_MODULES; m++) begin
      int first;
      int last;
      first = $urandom_range(NUM_PHY_LANES - 1);
      do last = $urandom_range(NUM_PHY_LANES - 1); while (last == first);
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        int p;
        int unsigned words;
        int unsigned bits;
        p = m * NUM_PHY_LANES + l;
        words = (l == first) ? 0 : (l == last) ? lane_skew_words : $urandom_range(lane_skew_words);
        bits = (offset31 && m == 1) ? WORD_W - 1 : $urandom_range(WORD_W - 1);
        skew[p] = (words + ((m == int'(later_module)) ? module_offset : 0)) * WORD_W + bits;
      end
    end
    if (late_lane >= 0) skew[late_lane] += late_bits;
    if (early_lane >= 0) begin
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        int p;
        p = (early_lane / NUM_PHY_LANES) * NUM_PHY_LANES + l;
        if (p != early_lane) skew[p] += early_bits;
      end
    end
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================
  // Each kept lane must show, in each cycle, the word sent latency cycles
  // before, where the latency is that of its module. A lane that has lost its
  // received words shows them not valid and with no marker.

  function automatic bit valid_model(input int p, input int unsigned s);
    int unsigned a;
    a = skew[p] / WORD_W;
    return rxv_hist[p][(s+a)%TX_HIST] && (skew[p] % WORD_W == 0 || rxv_hist[p][(s+a+1)%TX_HIST]);
  endfunction

  always @(posedge clk) begin
    if (rst_n && check_words) begin
      for (int p = 0; p < NUM_LANES; p++) begin
        int          m;
        int          l;
        int unsigned sent;
        bit          exp_valid;
        bit          exp_marker;
        m = p / NUM_PHY_LANES;
        l = p % NUM_PHY_LANES;
        if (kept[p]) begin
          sent = (tx_cycle - 1 - latency[m]) % TX_HIST;
          exp_valid = valid_model(p, sent);
          exp_marker = exp_valid && marker_hist[sent] &&
              rxv_hist[p][(sent+skew[p]/WORD_W+1)%TX_HIST];
          valid_checks++;
          if (out_valid[m][l] !== exp_valid) begin
            fail($sformatf("lane %0d valid %b expected %b", p, out_valid[m][l], exp_valid));
          end
          if (exp_valid) begin
            word_checks++;
            if (out_word[m][l] !== tx_hist[p][sent]) begin
              fail($sformatf(
                   "lane %0d word %h expected %h (latency %0d)",
                   p,
                   out_word[m][l],
                   tx_hist[p][sent],
                   latency[m]
                   ));
            end
          end
          marker_checks++;
          if (out_marker[m][l] !== exp_marker) begin
            fail($sformatf("lane %0d marker %b expected %b", p, out_marker[m][l], exp_marker));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Training
  // ==========================================================================

  task automatic pulse_search();
    @(negedge clk);
    search = 1'b1;
    channel_step();
    @(negedge clk);
    search = 1'b0;
    channel_step();
  endtask

  // o_done and the module skew are checked against the bound from the
  // search, with exactly the kept lanes deskewed. The bound is longer when
  // an enabled lane is never measured.
  task automatic train(input bit search_first);
    int unsigned waited;
    int unsigned bound;
    bound = ((lane_enable & ~live) == '0) ? DONE_BOUND : LEFT_OUT_BOUND;
    check_words = 1'b0;
    training    = 1'b1;
    if (search_first) begin
      pulse_search();
      if (done !== 1'b0 || module_skew_valid !== 1'b0 || modules_apart !== 1'b0 ||
          modules_in_range !== 1'b0 || module_skew !== '0) begin
        fail("search did not clear o_done and the module skew");
      end
    end
    waited = search_first ? 1 : 0;
    while (waited < bound && done !== 1'b1) begin
      run_cycles(1);
      waited++;
    end
    if (done !== 1'b1) begin
      fail($sformatf("o_done low %0d cycles after the search (deskewed %h)", bound, lane_deskewed));
      return;
    end
    $display("done %0d cycles after the search", waited);
    if ((lane_deskewed & lane_locked) !== kept) begin
      fail($sformatf("deskewed %h, expected %h", lane_deskewed, kept));
    end
    if (module_skew_valid !== expected_valid || modules_apart !== expected_apart ||
        modules_in_range !== (expected_valid && !expected_apart) ||
        module_skew !== SKEW_W'(expected_gap)) begin
      fail($sformatf(
           "module skew %0d valid %b apart %b in range %b, expected %0d %b %b",
           $signed(
               module_skew
           ),
           module_skew_valid,
           modules_apart,
           modules_in_range,
           expected_gap,
           expected_valid,
           expected_apart
           ));
    end

    // Blocks go on until the last delay reaches o_word, then traffic
    run_cycles(2 * TBLOCK_WORDS - block_word);
    training = 1'b0;
    run_cycles(HIST_WORDS + LATENCY + 2 * MODULE_RANGE);
    check_words = 1'b1;
  endtask

  // ==========================================================================
  // Moves
  // ==========================================================================
  // One move in each module at once, each committed without a wrap. The
  // monitor reads the lane one bit later for a move down and one bit earlier
  // for a move up, and the data words from c0 are noise up to c1 - 2.

  int unsigned moves_made;

  // ==========================================================================
  // Exit from low-power idle
  // ==========================================================================
  // With the modules in range every lane has the same latency, so the exit
  // check over all 36 lanes finds the first block good. o_exit_framed pulses
  // while word 2 of that block is on o_word and o_exit_marker while the marker
  // after the block with count 0 is, which the word checker sees as a marker.

  bit          check_exit;
  int unsigned exits_made;
  int unsigned framed_seen;
  int unsigned exit_markers_seen;

  always @(posedge clk) begin
    if (rst_n && check_exit) begin
      int unsigned sent;
      sent = tx_cycle - 1 - latency[0];
      if (exit_framed !== (sent == exit_start + 2)) begin
        fail($sformatf(
             "o_exit_framed %b with word %0d of the exit on o_word",
             exit_framed,
             int'(sent) - int'(exit_start)
             ));
      end
      if (exit_marker !== (sent == exit_marker_sent)) begin
        fail($sformatf(
             "o_exit_marker %b with word %0d of the exit on o_word",
             exit_marker,
             int'(sent) - int'(exit_start)
             ));
      end
      if (exit_framed === 1'b1) framed_seen++;
      if (exit_marker === 1'b1) exit_markers_seen++;
    end
  end

  task automatic idle_exit();
    int unsigned drain;
    drain = latency[0] + 4;
    markers_off = 1'b1;
    run_cycles(drain);
    @(negedge clk);
    pm_lanes         = kept;
    pm_idle          = 1'b1;
    exit_start       = tx_cycle + 1000;
    exit_marker_sent = tx_cycle + 1000;
    check_exit       = 1'b1;
    channel_step();
    run_cycles(20);
    @(negedge clk);
    pm_wake = 1'b1;
    channel_step();
    @(negedge clk);
    pm_wake   = 1'b0;
    exit_pos  = 0;
    exit_mode = 1'b1;
    channel_step();
    while (exit_mode) run_cycles(1);
    run_cycles(drain);
    @(negedge clk);
    pm_idle = 1'b0;
    channel_step();
    run_cycles(drain);
    check_exit  = 1'b0;
    markers_off = 1'b0;
    exits_made++;
  endtask

  task automatic two_moves();
    int lane [NUM_MODULES];
    int shift[NUM_MODULES];
    int c0;
    int c1;
    for (int m = 0; m < NUM_MODULES; m++) begin
      int offset;
      do lane[m] = m * NUM_PHY_LANES + $urandom_range(NUM_PHY_LANES - 1); while (!kept[lane[m]]);
      offset = skew[lane[m]] % WORD_W;
      shift[m] = (offset == WORD_W - 1) ? -1 : (offset == 0) ? 1 : ($urandom_range(1) ? 1 : -1);
      move_lane[m] = lane_idx_t'(lane[m] % NUM_PHY_LANES);
      move_down[m] = (shift[m] > 0);
      mon_shift[lane[m]] = shift[m];
    end
    c0 = 4;
    c1 = c0 + $urandom_range(20, 4);
    for (int t = 0; t <= c1 + 14; t++) begin
      @(negedge clk);
      for (int m = 0; m < NUM_MODULES; m++) begin
        move_active[m] = (t >= c0 - 2) && (t <= c1);
        move_to_mon[m] = (t == c0);
        move_to_data[m] = (t == c1);
        move_commit[m] = (t == c1);
        data_noise[lane[m]] = (t >= c0) && (t <= c1 - 2);
        if (t == c1 - 1) data_shift[lane[m]] = shift[m];
      end
      channel_step();
    end
    for (int m = 0; m < NUM_MODULES; m++) begin
      move_active[m] = 1'b0;
      moves_made++;
    end
    $display("moves on lanes %0d and %0d, shifts %0d and %0d", lane[0], lane[1], shift[0],
             shift[1]);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  int unsigned retrains = 1;
  int unsigned traffic_cycles = 400;
  int          lose_lane = -1;
  bit          moves;
  bit          exit_test;

  task automatic traffic_and_checks();
    run_cycles(traffic_cycles);
    if (moves) begin
      two_moves();
      run_cycles(traffic_cycles);
    end
    if (exit_test) begin
      idle_exit();
      run_cycles(traffic_cycles);
    end
    if (lose_lane >= 0) begin
      lost[lose_lane] = 1'b1;
      run_cycles(traffic_cycles);
      lost[lose_lane] = 1'b0;
    end
  endtask

  task automatic reset_channel();
    for (int p = 0; p < NUM_LANES; p++) begin
      data_shift[p] = 0;
      mon_shift[p]  = 0;
    end
    data_noise = '0;
    lost       = '0;
  endtask

  initial begin
    void'($value$plusargs("module_offset=%d", module_offset));
    void'($value$plusargs("later_module=%d", later_module));
    void'($value$plusargs("lane_skew=%d", lane_skew_words));
    void'($value$plusargs("retrains=%d", retrains));
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    void'($value$plusargs("marker_per_cent=%d", marker_per_cent));
    void'($value$plusargs("lose_lane=%d", lose_lane));
    void'($value$plusargs("late_lane=%d", late_lane));
    void'($value$plusargs("late_bits=%d", late_bits));
    void'($value$plusargs("early_lane=%d", early_lane));
    void'($value$plusargs("early_bits=%d", early_bits));
    void'($value$plusargs("dead_lane=%d", dead_lane));
    offset31          = $test$plusargs("offset31");
    module_one_off    = $test$plusargs("module_one_off");
    moves             = $test$plusargs("moves");
    exit_test         = $test$plusargs("exit_test");

    errors            = 0;
    word_checks       = 0;
    marker_checks     = 0;
    valid_checks      = 0;
    moves_made        = 0;
    tx_cycle          = 0;
    check_words       = 1'b0;
    training          = 1'b1;
    block_word        = $urandom_range(TBLOCK_WORDS - 1);
    block_count       = TBLOCK_COUNT_W'($urandom_range(255));
    move_active       = '0;
    move_lane         = '0;
    move_down         = '0;
    move_to_mon       = '0;
    move_to_data      = '0;
    move_commit       = '0;
    pm_idle           = 1'b0;
    pm_wake           = 1'b0;
    pm_lanes          = '0;
    markers_off       = 1'b0;
    exit_mode         = 1'b0;
    check_exit        = 1'b0;
    exits_made        = 0;
    framed_seen       = 0;
    exit_markers_seen = 0;
    reset_channel();
    for (int p = 0; p < NUM_LANES; p++) begin
      lfsr[p] = lfsr_seed(lane_idx_t'(p % NUM_PHY_LANES));
      for (int w = 0; w < HIST_WORDS; w++) line[p][w*WORD_W+:WORD_W] = $urandom();
    end
    lane_enable = '1;
    if (module_one_off) lane_enable[1] = '0;
    dead = '0;
    if (dead_lane >= 0) dead[dead_lane] = 1'b1;
    if ($test$plusargs("dead_module_1")) dead[NUM_LANES-1:NUM_PHY_LANES] = '1;
    live = lane_enable & ~dead;

    choose_skews();
    expect_outcome();
    rst_n  = 1'b0;
    search = 1'b0;
    run_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    channel_step();
    train(1'b0);
    traffic_and_checks();

    // Each retrain draws new lane skews with the same module offset
    for (int r = 0; r < int'(retrains); r++) begin
      check_words = 1'b0;
      reset_channel();
      choose_skews();
      expect_outcome();
      training = 1'b1;
      train(1'b1);
      traffic_and_checks();
    end

    $display("checks: %0d words, %0d valid flags, %0d markers, %0d moves, %0d exits", word_checks,
             valid_checks, marker_checks, moves_made, exits_made);
    if (word_checks < traffic_cycles * NUM_PHY_LANES) fail("too few words checked");
    if (moves && moves_made == 0) fail("no move made");
    if (exit_test && (framed_seen != exits_made || exit_markers_seen != exits_made)) begin
      fail($sformatf(
           "%0d exits gave %0d framed and %0d marker pulses",
           exits_made,
           framed_seen,
           exit_markers_seen
           ));
    end
    if (errors == 0)
      $display("TEST PASSED (%0d checks)", word_checks + valid_checks + marker_checks);
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog");
    $finish;
  end

endmodule
