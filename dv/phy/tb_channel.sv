// ============================================================================
// tb_channel.sv : checks of the channel model and flit monitor
// ============================================================================

module tb_channel;
  import hsd_pkg::*;

  import "DPI-C" function int unsigned hsd_zlib_crc32(
    input bit [2047:0] data,
    input int          nbytes
  );

  localparam int LANES = NUM_PHY_LANES;
  localparam int DIR_AB = 0;
  localparam int DIR_BA = 1;
  localparam int LOG_WORDS = 64;
  localparam int MAX_DELAY_BITS = 40 * WORD_W;
  localparam int WATCHDOG_CYCLES = 400_000;

  // --------------------------------------------------------------------------
  // Clock, watchdog and channel
  // --------------------------------------------------------------------------
  logic       clk;
  int         cycle;
  int         checks;
  int         failures;

  phy_words_t a_tx_word;
  phy_words_t b_tx_word;
  phy_words_t a_rx_word;
  phy_words_t b_rx_word;
  phy_words_t a_mon_word;
  phy_words_t b_mon_word;
  phy_mask_t  a_rx_valid;
  phy_mask_t  b_rx_valid;
  phy_mask_t  a_clk_good;
  phy_mask_t  b_clk_good;
  phy_mask_t  a_tx_idle;
  phy_mask_t  b_tx_idle;
  phy_mask_t  a_rx_sleep;
  phy_mask_t  b_rx_sleep;
  phy_mask_t  a_rx_idle;
  phy_mask_t  b_rx_idle;
  phy_codes_t a_data_code;
  phy_codes_t b_data_code;
  phy_codes_t a_mon_code;
  phy_codes_t b_mon_code;
  logic       a_sb_clk;
  logic       a_sb_data;
  logic       b_sb_clk;
  logic       b_sb_data;
  logic       a_sb_clk_in;
  logic       a_sb_data_in;
  logic       b_sb_clk_in;
  logic       b_sb_data_in;
  phy_words_t prbs_word;
  phy_words_t model_word;
  bit         prbs_on;

  assign a_tx_word = prbs_on ? prbs_word : model_word;

  initial clk = 1'b0;
  always #1.25ns clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  hsd_tb_channel u_channel (
      .i_clk           (clk),
      .i_a_tx_word     (a_tx_word),
      .o_a_rx_word     (a_rx_word),
      .o_a_rx_valid    (a_rx_valid),
      .i_a_data_code   (a_data_code),
      .i_a_mon_code    (a_mon_code),
      .o_a_mon_word    (a_mon_word),
      .o_a_clk_good    (a_clk_good),
      .i_a_tx_elec_idle(a_tx_idle),
      .i_a_rx_low_power(a_rx_sleep),
      .o_a_rx_elec_idle(a_rx_idle),
      .i_a_sb_clk      (a_sb_clk),
      .i_a_sb_data     (a_sb_data),
      .o_a_sb_clk      (a_sb_clk_in),
      .o_a_sb_data     (a_sb_data_in),
      .i_b_tx_word     (b_tx_word),
      .o_b_rx_word     (b_rx_word),
      .o_b_rx_valid    (b_rx_valid),
      .i_b_data_code   (b_data_code),
      .i_b_mon_code    (b_mon_code),
      .o_b_mon_word    (b_mon_word),
      .o_b_clk_good    (b_clk_good),
      .i_b_tx_elec_idle(b_tx_idle),
      .i_b_rx_low_power(b_rx_sleep),
      .o_b_rx_elec_idle(b_rx_idle),
      .i_b_sb_clk      (b_sb_clk),
      .i_b_sb_data     (b_sb_data),
      .o_b_sb_clk      (b_sb_clk_in),
      .o_b_sb_data     (b_sb_data_in)
  );

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      failures++;
      $error("cycle %0d: %s", cycle, msg);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Bit-serial PRBS on die A's lanes
  // --------------------------------------------------------------------------
  logic  [22:0] prbs_state[LANES];
  word_t        tx_log    [LANES] [LOG_WORDS];

  function automatic word_t serial_lfsr_word(ref logic [22:0] state);
    word_t w;
    for (int i = 0; i < WORD_W; i++) begin
      w[i]  = state[22] ^ state[17];
      state = {state[21:0], w[i]};
    end
    return w;
  endfunction

  // Die A's transmitter word of cycle c is logged at c modulo LOG_WORDS
  always @(posedge clk) begin
    if (prbs_on) begin
      for (int l = 0; l < LANES; l++) begin
        word_t w;
        w = serial_lfsr_word(prbs_state[l]);
        prbs_word[l] <= w;
        tx_log[l][(cycle+1)%LOG_WORDS] = w;
      end
    end
  end

  // Delay in bits of a received word against the transmitted stream, or -1
  function automatic int find_delay(int lane, word_t rx);
    longint base;
    base = longint'(cycle) * WORD_W;
    for (int delay = 0; delay < MAX_DELAY_BITS; delay++) begin
      word_t w;
      for (int i = 0; i < WORD_W; i++) begin
        longint pos;
        pos  = base + i - delay;
        w[i] = tx_log[lane][(pos/WORD_W)%LOG_WORDS][pos%WORD_W];
      end
      if (w == rx) return delay;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // PHY contract
  // --------------------------------------------------------------------------
  int centre[LANES];
  int width [LANES];
  int skew  [LANES];
  int offset[LANES];

  task automatic sweep(bit monitor, output bit pass[LANES][NUM_CODES],
                       output int delay[LANES][NUM_CODES]);
    for (int k = 0; k < NUM_CODES; k++) begin
      @(posedge clk);
      for (int l = 0; l < LANES; l++) begin
        if (monitor) b_mon_code[l] <= code_t'(k);
        else b_data_code[l] <= code_t'(k);
        pass[l][k]  = 1'b1;
        delay[l][k] = -2;
      end
      repeat (6) @(posedge clk);
      for (int n = 0; n < 8; n++) begin
        @(posedge clk);
        for (int l = 0; l < LANES; l++) begin
          int d;
          d = find_delay(l, monitor ? b_mon_word[l] : b_rx_word[l]);
          if (d < 0 || (delay[l][k] != -2 && d != delay[l][k])) pass[l][k] = 1'b0;
          delay[l][k] = d;
        end
      end
    end
  endtask

  // Runs of passing codes: returns their first codes and lengths
  function automatic void windows(bit pass[NUM_CODES], ref int first[$], ref int len[$]);
    int k;
    first.delete();
    len.delete();
    k = 0;
    while (k < NUM_CODES) begin
      if (pass[k]) begin
        int start;
        start = k;
        while (k < NUM_CODES && pass[k]) k++;
        first.push_back(start);
        len.push_back(k - start);
      end else begin
        k++;
      end
    end
  endfunction

  function automatic int wrap_dist(int a, int b);
    int d;
    d = (a - b) % CODES_PER_UI;
    if (d < 0) d += CODES_PER_UI;
    if (d > CODES_PER_UI / 2) d -= CODES_PER_UI;
    return d;
  endfunction

  task automatic test_phy();
    bit pass       [LANES] [NUM_CODES];
    int delay      [LANES] [NUM_CODES];
    int first      [    $];
    int len        [    $];
    int base_delay;
    int inner_delay[LANES];

    for (int l = 0; l < LANES; l++) begin
      prbs_state[l] = 23'h1234 + 23'(l * 977);
      skew[l]       = (l == 3) ? 256 : $urandom_range(200);
      centre[l]     = $urandom_range(63);
      width[l]      = $urandom_range(48, 24);
      offset[l]     = $urandom_range(8) - 4;
      u_channel.set_skew(DIR_AB, l, skew[l]);
      u_channel.set_eye(DIR_AB, l, centre[l], width[l]);
      u_channel.set_mon_offset(DIR_AB, l, offset[l]);
      u_channel.set_code_delay(DIR_AB, l, $urandom_range(3));
    end
    prbs_on = 1'b1;
    repeat (LOG_WORDS) @(posedge clk);

    // Data sampler eye, framing and skew
    sweep(1'b0, pass, delay);
    base_delay = -1;
    for (int l = 0; l < LANES; l++) begin
      windows(pass[l], first, len);
      check(first.size() >= 1 && first.size() <= 3, $sformatf(
            "lane %0d: %0d windows", l, first.size()));
      for (int w = 0; w < first.size(); w++) begin
        int mid;
        bit at_end;
        mid    = first[w] + len[w] / 2;
        at_end = (first[w] == 0) || (first[w] + len[w] == NUM_CODES);
        if (!at_end) begin
          // Codes within w/2 - 1 of the centre pass
          check(len[w] == 2 * ((width[l] - 2) / 2) + 1, $sformatf(
                "lane %0d: window of %0d codes, eye width %0d", l, len[w], width[l]));
          check(wrap_dist(mid, centre[l]) == 0, $sformatf(
                "lane %0d: window centre %0d, eye centre %0d", l, mid, centre[l]));
        end
        // Framing moves by one bit from one copy to the next
        if (w > 0) begin
          check(delay[l][first[w]] == delay[l][first[w-1]] - 1, $sformatf(
                "lane %0d: copies at %0d and %0d take bits %0d and %0d back",
                l,
                first[w-1],
                first[w],
                delay[l][first[w-1]],
                delay[l][first[w]]
                ));
        end
      end
      // Delay at the copy whose centre is the configured centre
      inner_delay[l] = delay[l][centre[l]];
      check(pass[l][centre[l]], $sformatf("lane %0d: eye centre %0d fails", l, centre[l]));
      if (base_delay < 0) base_delay = inner_delay[l] - skew[l];
      check(inner_delay[l] - skew[l] == base_delay, $sformatf(
            "lane %0d: delay %0d bits with skew %0d UI, others %0d",
            l,
            inner_delay[l],
            skew[l],
            base_delay
            ));
    end

    // Monitor sampler offset
    sweep(1'b1, pass, delay);
    for (int l = 0; l < LANES; l++) begin
      windows(pass[l], first, len);
      for (int w = 0; w < first.size(); w++) begin
        if (first[w] != 0 && first[w] + len[w] != NUM_CODES) begin
          int mid;
          mid = first[w] + len[w] / 2;
          check(wrap_dist(mid + offset[l], centre[l]) >= -1 && wrap_dist(mid + offset[l], centre[l]
                ) <= 1, $sformatf(
                "lane %0d: monitor window centre %0d, offset %0d, eye %0d",
                l,
                mid,
                offset[l],
                centre[l]
                ));
        end
      end
    end

    // A new code shows within four cycles
    @(posedge clk);
    for (int l = 0; l < LANES; l++) b_data_code[l] <= code_t'(centre[l]);
    repeat (8) @(posedge clk);
    for (int l = 0; l < LANES; l++) begin
      check(find_delay(l, b_rx_word[l]) == inner_delay[l], $sformatf("lane %0d: centre word", l));
      b_data_code[l] <= code_t'(centre[l] + CODES_PER_UI / 2);
    end
    // The word presented in the fourth cycle after the change is read at the fifth edge
    repeat (CODE_LATENCY + 1) @(posedge clk);
    for (int l = 0; l < LANES; l++) begin
      check(find_delay(l, b_rx_word[l]) != inner_delay[l], $sformatf(
            "lane %0d: code change not seen after %0d cycles", l, CODE_LATENCY));
      b_data_code[l] <= code_t'(centre[l]);
    end
    repeat (8) @(posedge clk);

    // Lane modes
    u_channel.set_lane_dead(DIR_AB, 5);
    u_channel.set_lane_mode(DIR_AB, 6, 3);
    u_channel.set_lane_mode(DIR_AB, 7, 2);
    repeat (3) @(posedge clk);
    check(!b_clk_good[5] && !b_rx_valid[5], "dead lane keeps its clock good");
    check(b_clk_good[6] && b_rx_valid[6] && b_rx_word[6] == '1, "stuck-at-one lane");
    check(b_clk_good[7] && b_rx_word[7] == '0, "stuck-at-zero lane");
    check(b_clk_good[8] && b_rx_valid[8] && find_delay(8, b_rx_word[8]) == inner_delay[8],
          "live lane beside dead ones");
    for (int l = 5; l <= 7; l++) u_channel.set_lane_mode(DIR_AB, l, 0);
    repeat (3) @(posedge clk);

    // Bit errors at 1e-3
    begin
      int              errors;
      int              bits;
      longint unsigned injected;
      errors   = 0;
      bits     = 0;
      injected = u_channel.bit_errors[DIR_AB];
      u_channel.set_ber(DIR_AB, 1.0e-3);
      repeat (2000) begin
        @(posedge clk);
        for (int l = 0; l < LANES; l++) begin
          word_t expect_word;
          for (int i = 0; i < WORD_W; i++) begin
            longint pos;
            pos            = longint'(cycle) * WORD_W + i - inner_delay[l];
            expect_word[i] = tx_log[l][(pos/WORD_W)%LOG_WORDS][pos%WORD_W];
          end
          errors += $countones(expect_word ^ b_rx_word[l]);
          bits += WORD_W;
        end
      end
      u_channel.set_ber(DIR_AB, 0.0);
      injected = u_channel.bit_errors[DIR_AB] - injected;
      $display("RESULT channel bit error rate %.2e over %0d bits (injected %0d)",
               real'(errors) / real'(bits), bits, injected);
      check(errors > bits / 1000 * 8 / 10 && errors < bits / 1000 * 12 / 10, $sformatf(
            "%0d bit errors in %0d bits at 1e-3", errors, bits));
    end

    // Drift: 20 codes later the window centre has moved by 20
    u_channel.set_drift(DIR_AB, 9, 16, 1);
    repeat (320) @(posedge clk);
    u_channel.set_drift(DIR_AB, 9, 0, 0);
    sweep(1'b0, pass, delay);
    windows(pass[9], first, len);
    begin
      bit found;
      found = 1'b0;
      for (int w = 0; w < first.size(); w++) begin
        int mid;
        mid = first[w] + len[w] / 2;
        if (first[w] != 0 && first[w] + len[w] != NUM_CODES && wrap_dist(
                mid, centre[9] + 20
            ) >= -1 && wrap_dist(
                mid, centre[9] + 20
            ) <= 1) begin
          found = 1'b1;
        end
      end
      check(found, "drifted eye not 20 codes on");
    end
    prbs_on = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Drift that turns
  // --------------------------------------------------------------------------
  // Lane 4 drifts up and turns at the two cycles of its list, lane 11 drifts
  // down and gets one turn while it drifts. The centre of each is checked
  // against its path in every cycle, and a sweep after the drift finds each
  // eye where the turns left it, 15 and 13 codes on, where a drift without
  // turns would have left it 25 codes on either way.
  localparam int TURN_PERIOD = 16;
  localparam int TURN_WIDTH = 30;
  localparam int TURN_CYCLES = 400;
  localparam int TURN_LANES = 2;
  localparam int TURN_LANE[TURN_LANES] = '{4, 11};
  localparam int TURN_STEP[TURN_LANES] = '{1, -1};
  localparam int TURN_FIRST = 160;
  localparam int TURN_SECOND = 240;
  localparam int TURN_LATE = 97;
  localparam int TURN_LATE_CALL = 50;
  localparam int TURN_SHIFT[TURN_LANES] = '{15, 13};

  // Centre movement of a lane since the start, wrapped to half a UI
  function automatic real turn_moved(int lane, real start_offset);
    real moved;
    moved = start_offset - u_channel.centre_offset(DIR_AB, lane, 0);
    while (moved > real'(CODES_PER_UI / 2)) moved -= real'(CODES_PER_UI);
    while (moved <= -real'(CODES_PER_UI / 2)) moved += real'(CODES_PER_UI);
    return moved;
  endfunction

  task automatic test_drift_turn();
    bit     pass        [     LANES] [NUM_CODES];
    int     delay       [     LANES] [NUM_CODES];
    int     first       [         $];
    int     len         [         $];
    int     start_centre[     LANES];
    real    start_offset[TURN_LANES];
    real    expected    [TURN_LANES];
    int     direction   [TURN_LANES];
    longint start;
    longint turns       [         $];
    int     bad;

    for (int l = 0; l < LANES; l++) begin
      prbs_state[l]   = 23'h3456 + 23'(l * 389);
      start_centre[l] = $urandom_range(63);
      u_channel.set_skew(DIR_AB, l, $urandom_range(200));
      u_channel.set_eye(DIR_AB, l, start_centre[l], TURN_WIDTH);
      u_channel.set_code_delay(DIR_AB, l, 0);
    end
    prbs_on = 1'b1;
    repeat (LOG_WORDS) @(posedge clk);

    // Drift from the step after this edge on
    @(negedge clk);
    start = longint'(u_channel.cycle);
    turns = '{start + TURN_FIRST, start + TURN_SECOND};
    u_channel.set_drift_turns(DIR_AB, TURN_LANE[0], turns);
    for (int i = 0; i < TURN_LANES; i++) begin
      start_offset[i] = u_channel.centre_offset(DIR_AB, TURN_LANE[i], 0);
      expected[i]     = 0.0;
      direction[i]    = TURN_STEP[i];
      u_channel.set_drift(DIR_AB, TURN_LANE[i], TURN_PERIOD, TURN_STEP[i]);
    end

    // Path of each centre, one step per cycle
    bad = 0;
    for (int n = 1; n <= TURN_CYCLES; n++) begin
      @(negedge clk);
      if (n == TURN_LATE_CALL) u_channel.add_drift_turn(DIR_AB, TURN_LANE[1], start + TURN_LATE);
      if (n == TURN_FIRST || n == TURN_SECOND) direction[0] = -direction[0];
      if (n == TURN_LATE) direction[1] = -direction[1];
      for (int i = 0; i < TURN_LANES; i++) begin
        real moved;
        expected[i] += real'(direction[i]) / real'(TURN_PERIOD);
        moved = turn_moved(TURN_LANE[i], start_offset[i]);
        if (moved - expected[i] > 1.0e-6 || expected[i] - moved > 1.0e-6) begin
          bad++;
          if (bad <= 5) begin
            check(1'b0, $sformatf(
                  "lane %0d: centre moved %0.4f codes after %0d cycles, %0.4f expected",
                  TURN_LANE[i],
                  moved,
                  n,
                  expected[i]
                  ));
          end
        end
      end
    end
    check(bad == 0, $sformatf("%0d lane cycles off the drift path", bad));
    check(u_channel.drift_turns_done[DIR_AB] == 3, $sformatf(
          "%0d drift turns taken, 3 expected", u_channel.drift_turns_done[DIR_AB]));
    for (int i = 0; i < TURN_LANES; i++) u_channel.set_drift(DIR_AB, TURN_LANE[i], 0, 0);

    // Windows of the drifted eyes
    sweep(1'b0, pass, delay);
    for (int i = 0; i < TURN_LANES; i++) begin
      int lane;
      int target;
      bit found;
      lane   = TURN_LANE[i];
      target = start_centre[lane] + TURN_SHIFT[i];
      found  = 1'b0;
      windows(pass[lane], first, len);
      for (int w = 0; w < first.size(); w++) begin
        if (first[w] != 0 && first[w] + len[w] != NUM_CODES && wrap_dist(
                first[w] + len[w] / 2, target
            ) == 0) begin
          found = 1'b1;
        end
      end
      check(found, $sformatf(
            "lane %0d: no eye centred %0d codes on from %0d after the turns",
            lane,
            TURN_SHIFT[i],
            start_centre[lane]
            ));
      $display("RESULT channel drift turn lane %0d: moved %0.4f codes, %0d expected", lane,
               turn_moved(lane, start_offset[i]), TURN_SHIFT[i]);
    end
    prbs_on = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Lane power
  // --------------------------------------------------------------------------
  // Every change is driven between two edges, so the PHY sees it first at
  // the next edge, cycle + 1. A word whose bits straddle two transmitted
  // words is invalid if either was not carried, so such a lane stays invalid
  // one cycle longer than its driver is off.
  int power_valid_fall[LANES];
  int power_valid_rise[LANES];
  int power_ei_rise   [LANES];
  int power_ei_fall   [LANES];

  task automatic power_watch(int cycles);
    phy_mask_t valid_prev;
    phy_mask_t ei_prev;
    valid_prev = b_rx_valid;
    ei_prev    = b_rx_idle;
    repeat (cycles) begin
      @(negedge clk);
      for (int l = 0; l < LANES; l++) begin
        if (valid_prev[l] && !b_rx_valid[l]) power_valid_fall[l] = cycle;
        if (!valid_prev[l] && b_rx_valid[l]) power_valid_rise[l] = cycle;
        if (!ei_prev[l] && b_rx_idle[l]) power_ei_rise[l] = cycle;
        if (ei_prev[l] && !b_rx_idle[l]) power_ei_fall[l] = cycle;
      end
      valid_prev = b_rx_valid;
      ei_prev    = b_rx_idle;
    end
  endtask

  // Data code nearest the eye centre of a lane
  function automatic int centre_code(int lane);
    int best;
    int best_residual;
    best          = 0;
    best_residual = NUM_CODES;
    for (int k = 0; k < NUM_CODES; k++) begin
      int r;
      r = u_channel.residual_at(DIR_AB, lane, k);
      if (r < 0) r = -r;
      if (r < best_residual) begin
        best          = k;
        best_residual = r;
      end
    end
    return best;
  endfunction

  task automatic test_power();
    int     off_edge;
    int     on_edge;
    int     delay      [LANES];
    int     sleep_edge;
    int     wake_edge;
    longint steps;

    for (int l = 0; l < LANES; l++) begin
      prbs_state[l] = 23'h2345 + 23'(l * 613);
      u_channel.set_skew(DIR_AB, l, $urandom_range(200));
      u_channel.set_eye(DIR_AB, l, $urandom_range(63), 40);
      u_channel.set_code_delay(DIR_AB, l, 0);
      b_data_code[l] <= code_t'(centre_code(l));
      b_mon_code[l]  <= code_t'(centre_code(l));
    end
    prbs_on = 1'b1;
    repeat (LOG_WORDS) @(posedge clk);
    check(b_rx_valid == '1 && b_rx_idle == '0 && b_clk_good == '1, "lanes driven and valid");

    // Driver off: each lane goes invalid after its delay, and shows idle
    // PHY_EI_DETECT cycles later
    for (int l = 0; l < LANES; l++) begin
      power_valid_fall[l] = -1;
      power_ei_rise[l]    = -1;
    end
    @(negedge clk);
    a_tx_idle = '1;
    off_edge  = cycle + 1;
    fork
      power_watch(300);
      begin
        // Drift goes on in electrical idle
        repeat (100) @(posedge clk);
        steps = u_channel.drift_moves[DIR_AB];
        u_channel.set_drift(DIR_AB, 9, 4, 1);
        repeat (80) @(posedge clk);
        u_channel.set_drift(DIR_AB, 9, 4, -1);
        steps = u_channel.drift_moves[DIR_AB] - steps;
        repeat (80) @(posedge clk);
        u_channel.set_drift(DIR_AB, 9, 0, 0);
      end
    join
    for (int l = 0; l < LANES; l++) begin
      delay[l] = power_valid_fall[l] - off_edge;
      check(delay[l] >= 1 && delay[l] <= 16, $sformatf(
            "lane %0d: invalid %0d cycles after the driver turned off", l, delay[l]));
      check(power_ei_rise[l] - power_valid_fall[l] == PHY_EI_DETECT, $sformatf(
            "lane %0d: electrical idle %0d cycles after the first undriven word",
            l,
            power_ei_rise[l] - power_valid_fall[l]
            ));
    end
    check(b_clk_good == '1, "clock good lost in electrical idle");
    check(steps == 20, $sformatf("%0d drift steps in electrical idle, 20 expected", steps));

    // Driver on: the first PHY_TX_WAKE words are lost
    for (int l = 0; l < LANES; l++) begin
      power_valid_rise[l] = -1;
      power_ei_fall[l]    = -1;
    end
    @(negedge clk);
    a_tx_idle = '0;
    on_edge   = cycle + 1;
    power_watch(60);
    for (int l = 0; l < LANES; l++) begin
      int straddle;
      straddle = (u_channel.lane_delay_ui(DIR_AB, l) % WORD_W != 0) ? 1 : 0;
      check(power_valid_rise[l] - on_edge == delay[l] + PHY_TX_WAKE + straddle, $sformatf(
            "lane %0d: valid %0d cycles after the driver turned on, delay %0d and wake time %0d",
            l,
            power_valid_rise[l] - on_edge,
            delay[l],
            PHY_TX_WAKE
            ));
      check(power_ei_fall[l] - power_valid_rise[l] == PHY_EI_DETECT, $sformatf(
            "lane %0d: electrical idle cleared %0d cycles after the first driven word",
            l,
            power_ei_fall[l] - power_valid_rise[l]
            ));
      check(find_delay(l, b_rx_word[l]) >= 0, $sformatf("lane %0d: word after the wake", l));
    end

    // Samplers off: no valid word while low power is high and for
    // PHY_RX_WAKE cycles after it falls, and electrical idle stays clear
    for (int l = 0; l < LANES; l++) begin
      power_valid_fall[l] = -1;
      power_valid_rise[l] = -1;
    end
    @(negedge clk);
    b_rx_sleep = '1;
    sleep_edge = cycle + 1;
    power_watch(30);
    b_rx_sleep = '0;
    wake_edge  = cycle + 1;
    power_watch(40);
    for (int l = 0; l < LANES; l++) begin
      check(power_valid_fall[l] == sleep_edge && power_valid_rise[l] == wake_edge + PHY_RX_WAKE,
            $sformatf(
            "lane %0d: invalid from %0d to %0d for low power from %0d to %0d",
            l,
            power_valid_fall[l],
            power_valid_rise[l],
            sleep_edge,
            wake_edge
            ));
    end
    check(b_rx_idle == '0, "electrical idle shown in low power on driven lanes");

    // Dead lanes are undriven, stuck lanes driven even with the driver off
    u_channel.set_lane_dead(DIR_AB, 5);
    a_tx_idle[6] = 1'b1;
    u_channel.set_lane_mode(DIR_AB, 6, 3);
    repeat (PHY_EI_DETECT + 4) @(posedge clk);
    check(b_rx_idle[5] && !b_rx_valid[5] && !b_clk_good[5], "dead lane not in electrical idle");
    check(!b_rx_idle[6] && b_rx_valid[6] && b_rx_word[6] == '1, "stuck lane shown as idle");
    u_channel.set_lane_mode(DIR_AB, 5, 0);
    u_channel.set_lane_mode(DIR_AB, 6, 0);
    a_tx_idle[6] = 1'b0;
    repeat (40) @(posedge clk);
    check(b_rx_idle == '0 && b_rx_valid == '1, "lanes restored");
    prbs_on = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Sideband
  // --------------------------------------------------------------------------
  bit   sb_sent     [$];
  bit   sb_seen     [$];
  logic sb_clk_prev;

  always @(posedge clk) begin
    if (b_sb_clk_in && !sb_clk_prev) sb_seen.push_back(b_sb_data_in);
    sb_clk_prev <= b_sb_clk_in;
  end

  task automatic send_frame();
    sb_sent.delete();
    sb_seen.delete();
    for (int i = 0; i < SB_FRAME_W; i++) sb_sent.push_back($urandom_range(1));
    for (int i = 0; i < SB_FRAME_W; i++) begin
      @(posedge clk);
      a_sb_data <= sb_sent[i];
      a_sb_clk  <= 1'b0;
      repeat (2) @(posedge clk);
      a_sb_clk <= 1'b1;
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    a_sb_clk <= 1'b0;
    repeat (SB_GAP_BITS * SB_BIT_CYCLES + 20) @(posedge clk);
  endtask

  function automatic int frame_diffs();
    int diffs;
    diffs = 0;
    if (sb_seen.size() != sb_sent.size()) return -1;
    for (int i = 0; i < sb_sent.size(); i++) if (sb_sent[i] != sb_seen[i]) diffs++;
    return diffs;
  endfunction

  task automatic test_sideband();
    u_channel.set_sb_delay(5);
    send_frame();
    check(frame_diffs() == 0, $sformatf("clean frame: %0d bits differ", frame_diffs()));
    u_channel.corrupt_sideband(DIR_AB, 1);
    send_frame();
    check(frame_diffs() == 1, $sformatf("one flip: %0d bits differ", frame_diffs()));
    send_frame();
    check(frame_diffs() == 0, "frame after a corrupted one");
    u_channel.set_sb_error(DIR_AB, 0.0, 0.05);
    send_frame();
    check(sb_seen.size() < SB_FRAME_W && sb_seen.size() > SB_FRAME_W / 2, $sformatf(
          "drops at 5%%: %0d bits of %0d", sb_seen.size(), SB_FRAME_W));
    u_channel.set_sb_error(DIR_AB, 1.0, 0.0);
    send_frame();
    check(frame_diffs() == SB_FRAME_W, "every bit flipped");
    u_channel.set_sb_error(DIR_AB, 0.0, 0.0);
    send_frame();
    check(frame_diffs() == 0, "clean frame after errors");
  endtask

  // --------------------------------------------------------------------------
  // Model transmitter for the flit monitor
  // --------------------------------------------------------------------------
  typedef bit [2047:0] flit_bits_t;

  int          tx_width;
  int          tx_phys           [2] [NUM_DATA_LANES];
  logic [22:0] tx_scram          [2] [NUM_DATA_LANES];
  int          flits_sent        [2];
  int          data_sent         [2];
  int          flits_since_marker[2];
  int          ack_to_send       [2];
  bit          ack_on            [2];
  bit          hold_on           [2];
  int          cred_count        [2];
  int          a_phase;

  function automatic flit_bits_t make_flit(int die, bit is_data, int seq, int payload_seed);
    flit_bits_t  f;
    flit_hdr_t   hdr;
    cred_field_t cred;
    int unsigned rnd;
    f   = '0;
    hdr = '0;
    rnd = payload_seed;
    if (is_data) begin
      for (int c = 0; c < BEATS_PER_FLIT; c++) begin
        hdr.tags[c] = chunk_tag_e'((c + payload_seed) % 4);
        if (hdr.tags[c] != TAG_NONE) begin
          for (int b = 64 * c; b < 64 * c + ((c == 3) ? 48 : 64); b++) begin
            rnd       = rnd * 1103515245 + 12345;
            f[8*b+:8] = rnd[23:16];
          end
        end
      end
      if (hdr.tags == '0) hdr.tags[0] = TAG_AXI;
      hdr.is_data = 1'b1;
    end
    // A null flit names the next new data flit
    hdr.seq       = seq_t'(seq);
    hdr.ack_valid = ack_on[die];
    hdr.hold      = hold_on[die];
    hdr.ack       = seq_t'(ack_to_send[die]);
    cred_count[die] += 3;
    cred.pending.cls   = 3'(CLS_MSG0);
    cred.pending.count = CRED_CNT_W'(cred_count[die]);
    cred.rotate.cls    = CLS_EMPTY;
    cred.rotate.count  = '0;
    f[8*240+:32]       = hdr;
    f[8*244+:32]       = cred;
    f[8*248+:32]       = hsd_zlib_crc32(f, 128);
    f[8*252+:32]       = hsd_zlib_crc32(f >> 1024, 120);
    return f;
  endfunction

  // Free-running PRBS that unused lanes carry, unless one is spoiled
  logic [22:0] idle_prbs [2] [LANES];
  int          spoil_lane[2];

  function automatic void reseed(int die);
    for (int i = 0; i < NUM_DATA_LANES; i++) tx_scram[die][i] = {5'(i), 18'h2_D4B1};
  endfunction

  task automatic drive(int die, phy_words_t words);
    if (die == 0) model_word <= words;
    else b_tx_word <= words;
    @(posedge clk);
  endtask

  task automatic send_marker(int die);
    phy_words_t words;
    for (int l = 0; l < LANES; l++) words[l] = serial_lfsr_word(idle_prbs[die][l]);
    for (int i = 0; i < tx_width; i++) words[tx_phys[die][i]] = MARKER_WORD;
    reseed(die);
    flits_since_marker[die] = 0;
    drive(die, words);
  endtask

  task automatic send_flit(int die, flit_bits_t f);
    int cycles;
    if (flits_since_marker[die] == MARKER_INTERVAL) send_marker(die);
    cycles = (tx_width == NUM_DATA_LANES) ? 4 : 8;
    for (int c = 0; c < cycles; c++) begin
      phy_words_t words;
      for (int l = 0; l < LANES; l++) words[l] = serial_lfsr_word(idle_prbs[die][l]);
      for (int i = 0; i < tx_width; i++) begin
        int byte_index;
        byte_index             = (tx_width == NUM_DATA_LANES) ? 64 * c + 4 * i : 32 * c + 4 * i;
        words[tx_phys[die][i]] = f[8*byte_index+:32] ^ serial_lfsr_word(tx_scram[die][i]);
      end
      if (spoil_lane[die] >= 0) words[spoil_lane[die]] = $urandom;
      drive(die, words);
    end
    flits_since_marker[die]++;
    flits_sent[die]++;
    if (f[8*242+2]) data_sent[die]++;
  endtask

  task automatic send_training(int die, int cycles);
    for (int c = 0; c < cycles; c++) begin
      phy_words_t words;
      for (int l = 0; l < LANES; l++) words[l] = (c % TBLOCK_WORDS == 0) ? COMMA_WORD : $urandom;
      drive(die, words);
    end
  endtask

  task automatic send_data(int die, int first, int last, int seed);
    for (int s = first; s <= last; s++) send_flit(die, make_flit(die, 1'b1, s & 255, s + seed));
  endtask

  task automatic test_monitor();
    int         errors_before;
    int         skip          [2];
    flit_bits_t bad;

    tx_width = $test$plusargs("half") ? NUM_HALF_LANES : NUM_DATA_LANES;
    for (int die = 0; die < 2; die++) begin
      int n;
      skip[0] = $urandom_range(LANES - 1);
      skip[1] = (tx_width == NUM_HALF_LANES) ? skip[0] : $urandom_range(LANES - 1);
      n       = 0;
      for (int l = 0; l < LANES && n < tx_width; l++) begin
        if (tx_width == NUM_HALF_LANES && die == 1 && l < 9) continue;
        if (l != skip[0] && l != skip[1]) tx_phys[die][n++] = l;
      end
      ack_on[die]      = 1'b0;
      hold_on[die]     = 1'b0;
      ack_to_send[die] = 0;
      cred_count[die]  = 0;
      flits_sent[die]  = 0;
      data_sent[die]   = 0;
    end
    a_phase = 0;
    for (int die = 0; die < 2; die++) begin
      for (int l = 0; l < LANES; l++) idle_prbs[die][l] = 23'h5A5A5 + 23'(l * 131 + die);
      spoil_lane[die] = -1;
    end

    fork
      // Die A: data flits with a go-back-N replay, then planted faults
      begin
        send_training(0, 64);
        send_marker(0);
        send_data(0, 0, 19, 0);
        while (!ack_on[1]) send_flit(0, make_flit(0, 1'b0, 20, 0));
        repeat (4) send_flit(0, make_flit(0, 1'b0, 20, 0));
        send_data(0, 10, 19, 0);
        send_data(0, 20, 299, 0);
        send_flit(0, make_flit(0, 1'b0, 300 & 255, 0));
        send_data(0, 300, 599, 0);
        a_phase = 1;
        send_training(0, 48);

        check(u_channel.mon_flits[DIR_AB] == flits_sent[0], $sformatf(
              "monitor saw %0d flits of %0d", u_channel.mon_flits[DIR_AB], flits_sent[0]));
        check(u_channel.mon_data_flits[DIR_AB] == data_sent[0], "data flit count");
        check(u_channel.mon_null_flits[DIR_AB] == flits_sent[0] - data_sent[0], "null flit count");
        check(u_channel.mon_flits[DIR_BA] + 1 >= flits_sent[1], "B>A flit count");
        check(u_channel.mon_replays[DIR_AB] == 1, "one replay seen");
        check(u_channel.mon_markers[DIR_AB] == 3, $sformatf(
              "%0d markers seen", u_channel.mon_markers[DIR_AB]));
        check(u_channel.mon_stream_ends[DIR_AB] == 1, "end of the first stream");
        check(u_channel.monitor_errors() == 0, "monitor errors on good traffic");

        u_channel.set_monitor_fatal(1'b0);
        errors_before = u_channel.monitor_errors();
        send_marker(0);
        // Bad CRC between good flits
        bad        = make_flit(0, 1'b1, 600, 600);
        bad[8*100] = !bad[8*100];
        send_flit(0, bad);
        send_data(0, 601, 610, 0);
        // Replay that skips the oldest flit not acked
        send_data(0, 605, 610, 0);
        // Flits sent on wire errors are counted, not flagged
        u_channel.set_ber(DIR_AB, 1.0e-4);
        send_data(0, 611, 640, 0);
        u_channel.set_ber(DIR_AB, 0.0);
        // An unused lane without its PRBS
        for (int l = 0; l < LANES; l++) begin
          bit used;
          used = 1'b0;
          for (int i = 0; i < tx_width; i++) if (tx_phys[0][i] == l) used = 1'b1;
          if (!used && spoil_lane[0] < 0) spoil_lane[0] = l;
        end
        send_data(0, 641, 650, 0);
        spoil_lane[0] = -1;
        a_phase       = 2;
        // Stream ends in training blocks
        send_training(0, 64);
        a_phase = 3;
      end
      // Die B: null flits acking die A, and one ack of a flit never sent
      begin
        send_training(1, 40);
        send_marker(1);
        while (a_phase < 2) begin
          if (flits_sent[0] >= 12 && !ack_on[1]) begin
            ack_on[1]      = 1'b1;
            ack_to_send[1] = 9;
          end
          if (flits_sent[0] >= 40) ack_to_send[1] = (flits_sent[0] - 10 - 12) & 255;
          if (a_phase == 1) ack_to_send[1] = 599;
          send_flit(1, make_flit(1, 1'b0, 0, 0));
        end
        ack_to_send[1] = 700;
        send_flit(1, make_flit(1, 1'b0, 0, 0));
        send_training(1, 64);
      end
    join
    repeat (10) @(posedge clk);
    $display("monitor found %0d planted errors", u_channel.monitor_errors() - errors_before);
    check(u_channel.mon_crc_errors[DIR_AB] == 1, "bad CRC not found");
    // Bad CRC, the skip past it, the short replay, the spoiled lane and the ack
    check(u_channel.monitor_errors() - errors_before == 5, $sformatf(
          "%0d errors found for 5 planted", u_channel.monitor_errors() - errors_before));
    check(u_channel.mon_corrupted[DIR_AB] > 0, "wire errors not counted");
    check(u_channel.mon_stream_ends[DIR_AB] == 2, "stream end not seen");
    u_channel.report();
  endtask

  // --------------------------------------------------------------------------
  // Idle entry and exit for the flit monitor
  // --------------------------------------------------------------------------
  localparam int EXIT_BLOCKS = 5;

  // IDLE flit naming the next data flit. Both flits of an entry are this one.
  function automatic flit_bits_t make_idle_flit(int die, int seq);
    flit_bits_t f;
    flit_hdr_t  hdr;
    f            = make_flit(die, 1'b0, 0, 0);
    hdr          = flit_hdr_t'(f[8*240+:32]);
    hdr.idle     = 1'b1;
    hdr.seq      = seq_t'(seq);
    f[8*240+:32] = hdr;
    f[8*248+:32] = hsd_zlib_crc32(f, 128);
    f[8*252+:32] = hsd_zlib_crc32(f >> 1024, 120);
    return f;
  endfunction

  // Lanes off for a number of cycles, with stale words presented
  task automatic send_elec_idle(int cycles, phy_mask_t lanes);
    a_tx_idle <= lanes;
    repeat (cycles) drive(0, model_word);
    a_tx_idle <= '0;
  endtask

  // Exit blocks on every lane, counting down to the marker. A count given
  // in bad_block replaces the count of that block.
  task automatic send_exit(int blocks, int bad_block);
    for (int b = 0; b < blocks; b++) begin
      for (int w = 0; w < TBLOCK_WORDS; w++) begin
        phy_words_t words;
        for (int l = 0; l < LANES; l++) begin
          word_t prbs;
          prbs = serial_lfsr_word(idle_prbs[0][l]);
          case (w)
            0:       words[l] = COMMA_WORD;
            1:       words[l] = {TBLOCK_TAG, 5'(l), 8'((b == bad_block) ? blocks : blocks - 1 - b)};
            default: words[l] = prbs;
          endcase
        end
        drive(0, words);
      end
    end
    send_marker(0);
  endtask

  task automatic send_idle_flits(int count, int seq);
    flit_bits_t f;
    f = make_idle_flit(0, seq);
    repeat (count) send_flit(0, f);
  endtask

  // Zero pad word on the lanes of the map, next PRBS word on the others
  task automatic send_pad();
    phy_words_t words;
    for (int l = 0; l < LANES; l++) words[l] = serial_lfsr_word(idle_prbs[0][l]);
    for (int i = 0; i < tx_width; i++) words[tx_phys[0][i]] = '0;
    drive(0, words);
  endtask

  // Die B acks die A's flits with null flits of its own
  bit b_running;

  task automatic b_null_flits();
    send_training(1, 64);
    send_marker(1);
    while (b_running) send_flit(1, make_flit(1, 1'b0, 0, 0));
    send_training(1, 64);
  endtask

  // Null flits of die A until the monitor has seen die B ack flit seq
  task automatic a_wait_acked(int seq);
    ack_to_send[1] = seq;
    ack_on[1]      = 1'b1;
    while (u_channel.mon[DIR_AB].acked != seq) send_flit(0, make_flit(0, 1'b0, (seq + 1) & 255, 0));
    send_flit(0, make_flit(0, 1'b0, (seq + 1) & 255, 0));
  endtask

  task automatic a_idle_period(int seq, int cycles);
    send_idle_flits(PM_IDLE_FLITS, seq);
    send_pad();
    send_elec_idle(cycles, '1);
    send_exit(EXIT_BLOCKS, -1);
  endtask

  task automatic test_monitor_idle();
    int              errors_before;
    longint unsigned breaks_before;
    tx_width = NUM_DATA_LANES;
    for (int die = 0; die < 2; die++) begin
      for (int i = 0; i < NUM_DATA_LANES; i++) tx_phys[die][i] = i;
      for (int l = 0; l < LANES; l++) idle_prbs[die][l] = 23'h3C3C3 + 23'(l * 71 + die);
      spoil_lane[die]  = -1;
      ack_on[die]      = 1'b0;
      hold_on[die]     = 1'b0;
      ack_to_send[die] = 0;
      cred_count[die]  = 0;
      flits_sent[die]  = 0;
      data_sent[die]   = 0;
    end
    b_running = 1'b1;
    fork
      b_null_flits();
    join_none

    // Flits, entry, idle, exit and flits again
    send_training(0, 64);
    send_marker(0);
    send_data(0, 0, 9, 0);
    a_wait_acked(9);
    send_idle_flits(PM_IDLE_FLITS, 10);
    send_pad();
    send_elec_idle(100, '1);
    send_exit(EXIT_BLOCKS, -1);
    send_data(0, 10, 29, 0);
    send_flit(0, make_flit(0, 1'b0, 30, 0));
    check(u_channel.mon_idle_flits[DIR_AB] == PM_IDLE_FLITS && u_channel.mon_entries[DIR_AB] == 1,
          $sformatf(
          "%0d IDLE flits and %0d entries seen",
          u_channel.mon_idle_flits[DIR_AB],
          u_channel.mon_entries[DIR_AB]
          ));
    check(u_channel.mon_idles[DIR_AB] == 1 && u_channel.mon_idle_cycles[DIR_AB] == 100, $sformatf(
          "%0d idle periods of %0d cycles",
          u_channel.mon_idles[DIR_AB],
          u_channel.mon_idle_cycles[DIR_AB]
          ));
    check(
        u_channel.mon_exits[DIR_AB] == 1 && u_channel.mon_exits_done[DIR_AB] == 1 &&
              u_channel.mon_exit_blocks[DIR_AB] == EXIT_BLOCKS,
        $sformatf(
        "%0d exits, %0d done, %0d blocks",
        u_channel.mon_exits[DIR_AB],
        u_channel.mon_exits_done[DIR_AB],
        u_channel.mon_exit_blocks[DIR_AB]
        ));
    check(u_channel.mon_data_flits[DIR_AB] == 30, $sformatf(
          "%0d data flits seen around an idle period", u_channel.mon_data_flits[DIR_AB]));

    // A partner hold that ended less than the pipeline allowance before the
    // IDLE flits, and one cleared long enough before them
    a_wait_acked(29);
    hold_on[1] = 1'b1;
    repeat (8) send_flit(0, make_flit(0, 1'b0, 30, 0));
    a_idle_period(30, 40);
    hold_on[1] = 1'b0;
    repeat (40) send_flit(0, make_flit(0, 1'b0, 30, 0));
    a_idle_period(30, 40);
    send_flit(0, make_flit(0, 1'b0, 30, 0));
    check(u_channel.monitor_errors() == 0, "monitor errors on a clean idle period");

    // Planted faults: a third IDLE flit, which stands where the pad belongs
    // and ends the stream as a break, idle inside a flit, idle on some lanes
    // only, and a count out of order, which ends the exit
    u_channel.set_monitor_fatal(1'b0);
    errors_before = u_channel.monitor_errors();
    breaks_before = u_channel.mon_exit_breaks[DIR_AB];
    send_idle_flits(PM_IDLE_FLITS + 1, 30);
    send_elec_idle(40, '1);
    send_exit(EXIT_BLOCKS, -1);
    send_data(0, 30, 31, 0);
    check(
        u_channel.mon_exit_breaks[DIR_AB] - breaks_before == 1 &&
            u_channel.monitor_errors() == errors_before,
        $sformatf(
        "%0d breaks and %0d errors for three IDLE flits",
        u_channel.mon_exit_breaks[DIR_AB] - breaks_before,
        u_channel.monitor_errors() - errors_before
        ));

    errors_before = u_channel.monitor_errors();
    for (int c = 0; c < 2; c++) begin
      phy_words_t words;
      for (int l = 0; l < LANES; l++) words[l] = $urandom;
      drive(0, words);
    end
    send_elec_idle(40, '1);
    send_exit(EXIT_BLOCKS, -1);
    send_data(0, 32, 33, 0);
    check(u_channel.monitor_errors() - errors_before == 1, $sformatf(
          "%0d errors for idle inside a flit", u_channel.monitor_errors() - errors_before));

    // IDLE flits with hold, with a data flit not acknowledged, and after a
    // partner hold older than the pipeline allowance
    a_wait_acked(33);
    errors_before = u_channel.monitor_errors();
    hold_on[0] = 1'b1;
    a_idle_period(34, 40);
    hold_on[0] = 1'b0;
    check(u_channel.monitor_errors() - errors_before == PM_IDLE_FLITS, $sformatf(
          "%0d errors for IDLE flits with hold", u_channel.monitor_errors() - errors_before));

    errors_before = u_channel.monitor_errors();
    send_data(0, 34, 35, 0);
    a_idle_period(36, 40);
    check(u_channel.monitor_errors() - errors_before == 1, $sformatf(
          "%0d errors for an entry with flits not acknowledged",
          u_channel.monitor_errors() - errors_before
          ));

    a_wait_acked(35);
    errors_before = u_channel.monitor_errors();
    hold_on[1] = 1'b1;
    repeat (32) send_flit(0, make_flit(0, 1'b0, 36, 0));
    a_idle_period(36, 40);
    hold_on[1] = 1'b0;
    check(u_channel.monitor_errors() - errors_before == 1, $sformatf(
          "%0d errors for an entry with the partner's hold set",
          u_channel.monitor_errors() - errors_before
          ));

    repeat (20) send_flit(0, make_flit(0, 1'b0, 36, 0));
    errors_before = u_channel.monitor_errors();
    send_idle_flits(PM_IDLE_FLITS, 36);
    send_pad();
    send_elec_idle(40, 18'h0_FFFE);
    send_exit(EXIT_BLOCKS, 2);
    check(u_channel.monitor_errors() - errors_before == 1, $sformatf(
          "%0d errors for idle on some lanes", u_channel.monitor_errors() - errors_before));
    check(u_channel.mon_exit_breaks[DIR_AB] == 2, $sformatf(
          "%0d breaks for a third IDLE flit and a count out of order",
          u_channel.mon_exit_breaks[DIR_AB]
          ));
    send_training(0, 64);
    b_running = 1'b0;
    repeat (80) @(posedge clk);
    u_channel.report();
  endtask

  // --------------------------------------------------------------------------
  // Wire error statistics
  // --------------------------------------------------------------------------
  // Full-width FEC map with logical lane l on physical lane l and the parity
  // lane on physical lane 16
  localparam int CODED_LANES = NUM_DATA_LANES + 1;
  localparam int CODED_SYMBOLS = 2 * CODED_LANES;
  localparam int COUNT_MAX = 4;

  function automatic real binomial_pmf(int n, int k, real p);
    real value;
    value = 1.0;
    for (int i = 0; i < k; i++) value = value * real'(n - i) / real'(i + 1) * p;
    return value * ((1.0 - p) ** (n - k));
  endfunction

  function automatic int capped(int count);
    return (count > COUNT_MAX) ? COUNT_MAX : count;
  endfunction

  // Observed count against a binomial expectation, within 5 standard
  // deviations and one count so that rare outcomes may still occur once
  function automatic void check_count(string what, longint unsigned seen, real trials, real p);
    real mean;
    real sigma;
    mean  = trials * p;
    sigma = $sqrt(trials * p * (1.0 - p));
    $display("RESULT channel %s: %0d, expected %0.1f (sigma %0.1f)", what, seen, mean, sigma);
    check(real'(seen) >= mean - 5.0 * sigma - 1.0 && real'(seen) <= mean + 5.0 * sigma + 1.0,
          $sformatf("%s: %0d where %0.1f is expected", what, seen, mean));
  endfunction

  // Draws the errors of many cycles straight from the injector, between
  // two clock edges so that the channel's own step takes none of them
  task automatic test_ber_statistics();
    real             rate;
    longint          cycles;
    longint unsigned seed;
    phy_words_t      flips;
    phy_words_t      last_flips;
    longint unsigned symbol_counts   [COUNT_MAX+1];
    longint unsigned cycle_counts    [COUNT_MAX+1];
    longint unsigned lane_errors     [      LANES];
    longint unsigned bit_errors;
    longint unsigned follow_pairs;
    longint unsigned same_lane_pairs;
    longint unsigned injected;
    int              symbols;
    int              per_cycle;
    real             q;
    real             p_bit;
    real             p_cycle;
    real             tail;

    rate   = 1.0e-3;
    cycles = 200_000;
    seed   = 64'd1;
    void'($value$plusargs("rate=%f", rate));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("error_seed=%d", seed));
    foreach (symbol_counts[i]) symbol_counts[i] = 0;
    foreach (cycle_counts[i]) cycle_counts[i] = 0;
    foreach (lane_errors[l]) lane_errors[l] = 0;
    bit_errors      = 0;
    follow_pairs    = 0;
    same_lane_pairs = 0;
    last_flips      = '0;

    @(posedge clk);
    injected = u_channel.bit_errors[DIR_AB];
    u_channel.set_error_seed(DIR_AB, seed);
    u_channel.set_ber(DIR_AB, rate);
    for (longint c = 0; c < cycles; c++) begin
      flips = u_channel.draw_errors(DIR_AB);

      // Symbol errors of the two codewords
      for (int w = 0; w < 2; w++) begin
        symbols = 0;
        for (int l = 0; l < CODED_LANES; l++) begin
          if (flips[l][8*w+:8] != '0) symbols++;
          if (flips[l][8*(w+2)+:8] != '0) symbols++;
        end
        symbol_counts[capped(symbols)]++;
      end

      // Bits of the cycle, by lane, and pairs across cycles
      per_cycle = 0;
      for (int l = 0; l < LANES; l++) begin
        lane_errors[l] += $countones(flips[l]);
        per_cycle += $countones(flips[l]);
        if (flips[l] != '0 && last_flips[l] != '0) same_lane_pairs++;
      end
      bit_errors += per_cycle;
      cycle_counts[capped(per_cycle)]++;
      if (flips != '0 && last_flips != '0) follow_pairs++;
      last_flips = flips;
    end
    u_channel.set_ber(DIR_AB, 0.0);
    injected = u_channel.bit_errors[DIR_AB] - injected;
    check(injected == bit_errors, $sformatf(
          "%0d bit errors counted by the channel, %0d in the drawn words", injected, bit_errors));

    // Independent bits at the rate: binomial counts per codeword and cycle
    p_bit = 1.0 - $exp(-rate);
    q     = 1.0 - (1.0 - p_bit) ** 8;
    $display("RESULT channel %0d cycles at %g per bit, seed %0d", cycles, rate, seed);
    check_count("bit errors", bit_errors, real'(cycles) * LANES * WORD_W, p_bit);
    for (int l = 0; l < LANES; l++) begin
      check_count($sformatf("bit errors of lane %0d", l), lane_errors[l], real'(cycles) * WORD_W,
                  p_bit);
    end
    tail = 1.0;
    for (int k = 0; k < COUNT_MAX; k++) begin
      check_count($sformatf("codewords with %0d wrong symbols", k), symbol_counts[k],
                  2.0 * real'(cycles), binomial_pmf(CODED_SYMBOLS, k, q));
      tail -= binomial_pmf(CODED_SYMBOLS, k, q);
    end
    check_count($sformatf("codewords with %0d or more wrong symbols", COUNT_MAX),
                symbol_counts[COUNT_MAX], 2.0 * real'(cycles), tail);
    tail = 1.0;
    for (int k = 0; k < COUNT_MAX; k++) begin
      check_count($sformatf("cycles with %0d bit errors", k), cycle_counts[k], real'(cycles),
                  binomial_pmf(LANES * WORD_W, k, p_bit));
      tail -= binomial_pmf(LANES * WORD_W, k, p_bit);
    end
    check_count($sformatf("cycles with %0d or more bit errors", COUNT_MAX), cycle_counts[COUNT_MAX],
                real'(cycles), tail);

    // Two cycles in a row with errors, anywhere and on one lane
    p_cycle = 1.0 - (1.0 - p_bit) ** (LANES * WORD_W);
    check_count("cycle pairs with errors in both", follow_pairs, real'(cycles - 1),
                p_cycle * p_cycle);
    check_count("lane word pairs with errors in both", same_lane_pairs, real'(cycles - 1) * LANES,
                (1.0 - (1.0 - p_bit) ** WORD_W) ** 2);
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  initial begin
    cycle       = 0;
    checks      = 0;
    failures    = 0;
    prbs_on     = 1'b0;
    model_word  = '0;
    prbs_word   = '0;
    b_tx_word   = '0;
    a_tx_idle   = '0;
    b_tx_idle   = '0;
    a_rx_sleep  = '0;
    b_rx_sleep  = '0;
    a_data_code = '0;
    b_data_code = '0;
    a_mon_code  = '0;
    b_mon_code  = '0;
    a_sb_clk    = 1'b0;
    a_sb_data   = 1'b0;
    b_sb_clk    = 1'b0;
    b_sb_data   = 1'b0;
    sb_clk_prev = 1'b0;
    wait (u_channel.configured);
    @(posedge clk);

    if ($test$plusargs("phy")) test_phy();
    if ($test$plusargs("power")) test_power();
    if ($test$plusargs("drift_turn")) test_drift_turn();
    if ($test$plusargs("sideband")) test_sideband();
    if ($test$plusargs("ber_statistics")) test_ber_statistics();
    if ($test$plusargs("monitor")) begin
      // The flits below follow the go-back-N rules
      u_channel.set_monitor_sel(DIR_AB, 1'b0);
      u_channel.set_monitor_sel(DIR_BA, 1'b0);
      test_monitor();
    end
    if ($test$plusargs("idle")) begin
      u_channel.set_monitor_sel(DIR_AB, 1'b0);
      test_monitor_idle();
    end

    $display("RESULT channel checks %0d, failures %0d", checks, failures);
    if (checks > 0 && failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
