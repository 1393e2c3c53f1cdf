// ============================================================================
// tb_hsd_align.sv : lock and deskew testbench with bit-level skew
// ============================================================================

module tb_hsd_align;
  import hsd_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned MAX_SKEW_BITS = 256;
  localparam int unsigned HIST_WORDS = 16;
  localparam int unsigned TX_HIST = 64;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic       clk = 1'b0;
  logic       rst_n;
  phy_words_t rx_word;
  phy_mask_t  rx_valid;
  logic       search;
  phy_mask_t  lane_enable;
  phy_mask_t  lane_locked;
  phy_mask_t  lane_deskewed;
  logic       done;
  phy_words_t out_word;
  phy_mask_t  out_marker;

  always #5 clk = !clk;

  hsd_align u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rx_word      (rx_word),
      .i_rx_valid     (rx_valid),
      .i_search       (search),
      .i_lane_enable  (lane_enable),
      .o_lane_locked  (lane_locked),
      .o_lane_deskewed(lane_deskewed),
      .o_done         (done),
      .o_word         (out_word),
      .o_marker       (out_marker)
  );

  // ==========================================================================
  // Transmitter and channel model
  // ==========================================================================
  // Every lane sends the same pattern kind in the same cycle. The channel
  // delays each lane's bit stream by its skew in bits, and the receiver cuts
  // it into 32-bit words with bit 0 first.

  typedef enum int {
    TX_BLOCKS,
    TX_TRAFFIC
  } tx_mode_e;

  tx_mode_e                            tx_mode;
  int unsigned                         tx_cycle;
  int unsigned                         block_word;
  logic        [   TBLOCK_COUNT_W-1:0] block_count;
  lfsr_t                               lfsr                [NUM_PHY_LANES];
  word_t                               tx_now              [NUM_PHY_LANES];
  bit                                  marker_now;
  logic        [HIST_WORDS*WORD_W-1:0] line                [NUM_PHY_LANES];
  int unsigned                         skew                [NUM_PHY_LANES];
  phy_mask_t                           dead;
  phy_mask_t                           silent;
  bit                                  send_marker;
  int unsigned                         error_per_mille = 0;
  bit                                  inject_errors;

  // Sent words and marker flags by cycle, for the checker
  word_t                               tx_hist             [NUM_PHY_LANES] [TX_HIST];
  bit                                  marker_hist         [      TX_HIST];

  function automatic word_t next_tx_word(input int p);
    word_t w;
    if (tx_mode == TX_BLOCKS) begin
      case (block_word)
        0: w = COMMA_WORD;
        1: w = {TBLOCK_TAG, lane_idx_t'(p), block_count};
        default: begin
          w       = lfsr_word(lfsr[p]);
          lfsr[p] = lfsr_next(lfsr[p]);
        end
      endcase
    end else begin
      w = $urandom();
      if (marker_now) w = MARKER_WORD;
    end
    return w;
  endfunction

  // Advances the transmitter by one cycle and drives the received words
  task automatic channel_step();
    marker_now  = (tx_mode == TX_TRAFFIC) && send_marker;
    send_marker = 1'b0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      tx_now[p]                    = next_tx_word(p);
      tx_hist[p][tx_cycle%TX_HIST] = tx_now[p];
      line[p]                      = {tx_now[p], line[p][HIST_WORDS*WORD_W-1:WORD_W]};
      if (silent[p]) rx_word[p] = '0;
      else if (dead[p]) rx_word[p] = $urandom();
      else rx_word[p] = line[p][(HIST_WORDS-1)*WORD_W-skew[p]+:WORD_W];
      // Bit errors while training only, as traffic is checked word by word
      // The bit index is drawn first, because Verilator evaluates the index
      // of a compound assignment twice and then often flips nothing.
      if (inject_errors && $urandom_range(999) < error_per_mille) begin
        int unsigned bit_index;
        bit_index = $urandom_range(WORD_W - 1);
        rx_word[p][bit_index] = !rx_word[p][bit_index];
      end
      rx_valid[p] = !silent[p];
    end
    marker_hist[tx_cycle%TX_HIST] = marker_now;
    if (tx_mode == TX_BLOCKS) begin
      block_word = (block_word + 1) % TBLOCK_WORDS;
      if (block_word == 0) block_count++;
    end
    tx_cycle++;
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================
  // Once the live lanes are deskewed, every one of them must show, in the
  // same cycle, the word sent in cycle (now - latency), where the latency is
  // set by the latest live lane.

  int unsigned errors;
  int unsigned checks;
  int unsigned word_checks;
  int unsigned marker_checks;
  bit          check_words;
  int unsigned latency;
  phy_mask_t   live;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", tx_cycle, msg);
  endtask

  function automatic int unsigned expected_latency();
    int unsigned worst;
    worst = 0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (live[p] && skew[p] / WORD_W > worst) worst = skew[p] / WORD_W;
    end
    return worst + LATENCY;
  endfunction

  always @(posedge clk) begin
    if (rst_n && check_words) begin
      int unsigned sent;
      sent = (tx_cycle - 1 - latency) % TX_HIST;
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (live[p]) begin
          word_checks++;
          if (out_word[p] !== tx_hist[p][sent]) begin
            fail($sformatf(
                 "lane %0d word %h expected %h (latency %0d)",
                 p,
                 out_word[p],
                 tx_hist[p][sent],
                 latency
                 ));
          end
          marker_checks++;
          if (out_marker[p] !== marker_hist[sent]) begin
            fail($sformatf("lane %0d marker %0b expected %0b", p, out_marker[p], marker_hist[sent]
                 ));
          end
        end else if (out_marker[p] === 1'b1 && !lane_deskewed[p]) begin
          fail($sformatf("marker on lane %0d, which is not deskewed", p));
        end
      end
    end
  end

  // A search drops every delay at once. With +search_in_traffic the skews
  // stay across a retrain, and the two words after the search, still in the
  // old framing, must come out of each lane without its delay.
  bit          search_in_traffic;
  bit          search_armed;
  int unsigned search_cycle;

  always @(posedge clk) begin
    if (rst_n && search_armed && tx_cycle >= search_cycle + 2 && tx_cycle <= search_cycle + 3) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (live[p]) begin
          int unsigned sent;
          sent = (tx_cycle - 1 - LATENCY - skew[p] / WORD_W) % TX_HIST;
          checks++;
          if (out_word[p] !== tx_hist[p][sent]) begin
            fail($sformatf(
                 "lane %0d word %h after a search, expected %h without delay",
                 p,
                 out_word[p],
                 tx_hist[p][sent]
                 ));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Scenario
  // ==========================================================================

  string       skew_mode = "random";
  int unsigned offset_base = 0;
  int unsigned dead_lanes = 0;
  int unsigned silent_lanes = 0;
  int unsigned disabled_lanes = 0;
  int unsigned retrains = 1;
  int unsigned resets = 1;
  int unsigned traffic_cycles = 2000;
  int unsigned done_bound = 200;
  int unsigned enable_drops = 0;
  bit          edge_drive = 1'b0;

  task automatic choose_skews();
    int unsigned base;
    int unsigned late;
    base = $urandom_range(31);
    late = $urandom_range(NUM_PHY_LANES - 1);
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      case (skew_mode)
        "offsets": begin
          // Bit offsets offset_base .. offset_base + 17, word skew 0 to 7
          skew[p] = (offset_base + p) % WORD_W + WORD_W * $urandom_range(7);
        end
        "eight": begin
          // One lane exactly 8 words behind all others
          skew[p] = base + ((p == late) ? MAX_SKEW_BITS : 0);
        end
        "eight_early": begin
          // One lane exactly 8 words ahead of all others
          skew[p] = base + ((p == late) ? 0 : MAX_SKEW_BITS);
        end
        default: begin
          skew[p] = base + $urandom_range(MAX_SKEW_BITS);
        end
      endcase
    end
    $display("skews (bits): %p", skew);
  endtask

  function automatic phy_mask_t pick_lanes(input int unsigned count, input phy_mask_t avoid);
    phy_mask_t m;
    int        lane;
    m = '0;
    for (int k = 0; k < count; k++) begin
      do lane = $urandom_range(NUM_PHY_LANES - 1); while (m[lane] || avoid[lane]);
      m[lane] = 1'b1;
    end
    return m;
  endfunction

  task automatic run_cycles(input int unsigned n);
    repeat (n) begin
      @(negedge clk);
      channel_step();
    end
  endtask

  // Controls change either between clock edges or, like the outputs of the
  // training state machine, just after a rising edge
  task automatic pulse_search();
    if (edge_drive) begin
      @(posedge clk);
      search <= 1'b1;
      run_cycles(1);
      @(posedge clk);
      search <= 1'b0;
      run_cycles(1);
    end else begin
      @(negedge clk);
      search = 1'b1;
      channel_step();
      search_cycle = tx_cycle;
      @(negedge clk);
      search = 1'b0;
      channel_step();
    end
  endtask

  task automatic drop_enable(input int lane);
    if (edge_drive) begin
      @(posedge clk);
      lane_enable[lane] <= 1'b0;
      run_cycles(1);
      @(posedge clk);
      lane_enable[lane] <= 1'b1;
      run_cycles(1);
    end else begin
      @(negedge clk);
      lane_enable[lane] = 1'b0;
      channel_step();
      @(negedge clk);
      lane_enable[lane] = 1'b1;
      channel_step();
    end
  endtask

  task automatic wait_deskewed();
    int unsigned waited;
    waited = 0;
    while (waited < done_bound && (lane_deskewed & live) != live) begin
      run_cycles(1);
      waited++;
    end
    if ((lane_deskewed & live) != live) begin
      fail($sformatf(
           "live lanes %h not deskewed after %0d cycles (locked %h deskewed %h)",
           live,
           done_bound,
           lane_locked,
           lane_deskewed
           ));
    end
  endtask

  // Training blocks until the live lanes are deskewed, then traffic with
  // markers, checked word by word.
  task automatic train_and_check(input bit search_first);
    check_words   = 1'b0;
    tx_mode       = TX_BLOCKS;
    inject_errors = 1'b1;
    if (search_first) pulse_search();
    wait_deskewed();

    // A locked lane whose enable falls for one cycle unlocks and trains again
    for (int d = 0; d < enable_drops; d++) begin
      int lane;
      do lane = $urandom_range(NUM_PHY_LANES - 1); while (!live[lane]);
      drop_enable(lane);
      checks++;
      if (lane_locked[lane] !== 1'b0)
        fail($sformatf("lane %0d kept its lock without enable", lane));
      wait_deskewed();
    end
    inject_errors = 1'b0;
    run_cycles(TBLOCK_WORDS * 2);
    checks++;
    if (done !== (live == lane_enable)) begin
      fail($sformatf("done %0b with live %h enabled %h", done, live, lane_enable));
    end
    checks++;
    if ((lane_locked & ~live) != '0) begin
      fail($sformatf("lanes %h locked without a pattern", lane_locked & ~live));
    end
    checks++;
    if ((lane_deskewed & ~live) != '0) begin
      fail($sformatf("lanes %h deskewed without a pattern", lane_deskewed & ~live));
    end

    // Traffic, with a marker now and then
    latency     = expected_latency();
    check_words = 1'b1;
    tx_mode     = TX_TRAFFIC;
    for (int c = 0; c < traffic_cycles; c++) begin
      if ($urandom_range(99) == 0) send_marker = 1'b1;
      run_cycles(1);
    end
    check_words = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("skew_mode=%s", skew_mode));
    void'($value$plusargs("offset_base=%d", offset_base));
    void'($value$plusargs("dead_lanes=%d", dead_lanes));
    void'($value$plusargs("silent_lanes=%d", silent_lanes));
    void'($value$plusargs("disabled_lanes=%d", disabled_lanes));
    void'($value$plusargs("retrains=%d", retrains));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    void'($value$plusargs("error_per_mille=%d", error_per_mille));
    void'($value$plusargs("done_bound=%d", done_bound));
    void'($value$plusargs("enable_drops=%d", enable_drops));
    edge_drive        = $test$plusargs("edge_drive");
    search_in_traffic = $test$plusargs("search_in_traffic");

    errors            = 0;
    checks            = 0;
    word_checks       = 0;
    marker_checks     = 0;
    check_words       = 1'b0;
    tx_cycle          = 0;
    block_word        = $urandom_range(TBLOCK_WORDS - 1);
    block_count       = TBLOCK_COUNT_W'($urandom_range(255));
    send_marker       = 1'b0;
    marker_now        = 1'b0;
    tx_mode           = TX_BLOCKS;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      lfsr[p] = lfsr_seed(lane_idx_t'(p));
      for (int w = 0; w < HIST_WORDS; w++) line[p][w*WORD_W+:WORD_W] = $urandom();
    end

    dead        = pick_lanes(dead_lanes, '0);
    silent      = pick_lanes(silent_lanes, dead);
    lane_enable = ~pick_lanes(disabled_lanes, dead | silent);
    live        = lane_enable & ~dead & ~silent;
    choose_skews();
    $display("dead %h silent %h enabled %h", dead, silent, lane_enable);

    rst_n  = 1'b0;
    search = 1'b0;
    run_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    channel_step();

    // First training straight out of reset, without a search pulse
    train_and_check(1'b0);

    // Retrains with new skews, entered while traffic runs
    for (int r = 0; r < retrains; r++) begin
      if (!search_in_traffic) choose_skews();
      search_armed = search_in_traffic;
      train_and_check(1'b1);
      search_armed = 1'b0;
    end

    // Resets under traffic, then a search in the first cycle after reset
    for (int r = 0; r < resets; r++) begin
      tx_mode = TX_TRAFFIC;
      run_cycles($urandom_range(50, 10));
      @(negedge clk);
      rst_n = 1'b0;
      channel_step();
      @(negedge clk);
      rst_n   = 1'b1;
      tx_mode = TX_BLOCKS;
      channel_step();
      checks++;
      if (done !== 1'b0 || lane_locked !== '0 || out_marker !== '0) begin
        fail("state survived the reset");
      end
      choose_skews();
      train_and_check(1'b1);
    end

    checks += word_checks + marker_checks;
    if (word_checks == 0) fail("no words checked");
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
