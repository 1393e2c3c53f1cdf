// ============================================================================
// tb_hsd_lane_map.sv : lane map testbench with map model
// ============================================================================

module tb_hsd_lane_map;
  import hsd_pkg::*;

  localparam int unsigned WATCHDOG = 400_000;
  localparam lane_idx_t NO_LANE = '1;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                             clk = 1'b0;
  logic                             rst_n;
  logic                             load;
  phy_mask_t                        tx_good;
  phy_mask_t                        rx_good;
  logic                             tx_ok;
  logic                             tx_half;
  logic                             rx_ok;
  logic                             rx_half;
  lane_map_t                        tx_map;
  lane_map_t                        rx_map;
  tx_pattern_e                      tx_pattern;
  data_words_t                      tx_logical;
  phy_words_t                       tx_pattern_word;
  phy_words_t                       phy_tx_word;
  phy_words_t                       rx_word;
  phy_mask_t                        rx_marker;
  phy_mask_t                        rx_valid;
  data_words_t                      rx_logical;
  logic        [NUM_DATA_LANES-1:0] rx_logical_marker;
  logic        [NUM_DATA_LANES-1:0] rx_logical_valid;

  always #5 clk = !clk;

  hsd_lane_map u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_load           (load),
      .i_tx_good        (tx_good),
      .i_rx_good        (rx_good),
      .o_tx_ok          (tx_ok),
      .o_tx_half        (tx_half),
      .o_rx_ok          (rx_ok),
      .o_rx_half        (rx_half),
      .o_tx_map         (tx_map),
      .o_rx_map         (rx_map),
      .i_tx_pattern     (tx_pattern),
      .i_tx_logical     (tx_logical),
      .i_tx_pattern_word(tx_pattern_word),
      .o_phy_tx_word    (phy_tx_word),
      .i_rx_word        (rx_word),
      .i_rx_marker      (rx_marker),
      .i_rx_valid       (rx_valid),
      .o_rx_logical     (rx_logical),
      .o_rx_marker      (rx_logical_marker),
      .o_rx_valid       (rx_logical_valid)
  );

  // ==========================================================================
  // Map model
  // ==========================================================================
  // Lists the good lanes of the group in order and hands them out.

  typedef struct {
    bit        ok;
    bit        half;
    lane_map_t map;
  } model_map_t;

  function automatic model_map_t model_compute(input phy_mask_t good);
    model_map_t m;
    int         all_good[$];
    int         low_good[$];
    int         up_good [$];
    int         chosen  [$];
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (good[p]) begin
        all_good.push_back(p);
        if (p <= 8) low_good.push_back(p);
        else up_good.push_back(p);
      end
    end
    m.ok   = 1'b1;
    m.half = 1'b1;
    if (all_good.size() >= 16) begin
      chosen = all_good;
      m.half = 1'b0;
    end else if (low_good.size() >= 8) begin
      chosen = low_good;
    end else if (up_good.size() >= 8) begin
      chosen = up_good;
    end else begin
      m.ok   = 1'b0;
      m.half = 1'b0;
    end
    for (int i = 0; i < NUM_DATA_LANES; i++) begin
      if (m.ok && i < (m.half ? 8 : 16)) m.map[i] = lane_idx_t'(chosen[i]);
      else m.map[i] = NO_LANE;
    end
    return m;
  endfunction

  function automatic model_map_t model_reset();
    model_map_t m;
    m.ok   = 1'b0;
    m.half = 1'b0;
    for (int i = 0; i < NUM_DATA_LANES; i++) m.map[i] = NO_LANE;
    return m;
  endfunction

  // ==========================================================================
  // Checker
  // ==========================================================================

  model_map_t                       tx_model;
  model_map_t                       rx_model;
  phy_words_t                       exp_tx_word;
  data_words_t                      exp_rx_word;
  logic        [NUM_DATA_LANES-1:0] exp_rx_marker;
  logic        [NUM_DATA_LANES-1:0] exp_rx_valid;
  int unsigned                      valid_checks_full;
  int unsigned                      valid_checks_half;
  int unsigned                      checks;
  int unsigned                      errors;
  int unsigned                      cycle;
  bit                               checking;

  task automatic check_eq(input string what, input logic [63:0] seen, input logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("cycle %0d: %s seen %h expected %h (tx_good %h rx_good %h)", cycle, what, seen,
             expected, tx_good, rx_good);
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (checking) begin
      // Outputs registered at the previous edge
      check_eq("tx_ok", 64'(tx_ok), 64'(tx_model.ok));
      check_eq("tx_half", 64'(tx_half), 64'(tx_model.half));
      check_eq("rx_ok", 64'(rx_ok), 64'(rx_model.ok));
      check_eq("rx_half", 64'(rx_half), 64'(rx_model.half));
      for (int i = 0; i < NUM_DATA_LANES; i++) begin
        check_eq($sformatf("tx_map[%0d]", i), 64'(tx_map[i]), 64'(tx_model.map[i]));
        check_eq($sformatf("rx_map[%0d]", i), 64'(rx_map[i]), 64'(rx_model.map[i]));
        check_eq($sformatf("rx_logical[%0d]", i), 64'(rx_logical[i]), 64'(exp_rx_word[i]));
      end
      check_eq("rx_marker", 64'(rx_logical_marker), 64'(exp_rx_marker));
      check_eq("rx_valid", 64'(rx_logical_valid), 64'(exp_rx_valid));
      // Valid flags of mapped lanes, counted by width
      if (rx_model.ok && exp_rx_valid != '0 && exp_rx_valid != '1) begin
        if (rx_model.half) valid_checks_half++;
        else valid_checks_full++;
      end
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        check_eq($sformatf("phy_tx_word[%0d]", p), 64'(phy_tx_word[p]), 64'(exp_tx_word[p]));
      end
    end

    // Expected results of this edge, from the map before any load
    if (!rst_n) begin
      exp_tx_word   = '0;
      exp_rx_word   = '0;
      exp_rx_marker = '0;
      exp_rx_valid  = '0;
      tx_model      = model_reset();
      rx_model      = model_reset();
    end else begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        int logical;
        logical = -1;
        for (int i = 0; i < NUM_DATA_LANES; i++) begin
          if (tx_model.map[i] == lane_idx_t'(p)) logical = i;
        end
        if (tx_pattern == PAT_FLIT && logical >= 0) exp_tx_word[p] = tx_logical[logical];
        else exp_tx_word[p] = tx_pattern_word[p];
      end
      for (int i = 0; i < NUM_DATA_LANES; i++) begin
        if (rx_model.map[i] != NO_LANE) begin
          exp_rx_word[i]   = rx_word[rx_model.map[i]];
          exp_rx_marker[i] = rx_marker[rx_model.map[i]];
          exp_rx_valid[i]  = rx_valid[rx_model.map[i]];
        end else begin
          exp_rx_word[i]   = '0;
          exp_rx_marker[i] = 1'b0;
          exp_rx_valid[i]  = 1'b0;
        end
      end
      if (load) begin
        tx_model = model_compute(tx_good);
        rx_model = model_compute(rx_good);
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic randomize_data();
    tx_pattern = tx_pattern_e'($urandom_range(3));
    if ($urandom_range(1)) tx_pattern = PAT_FLIT;
    for (int i = 0; i < NUM_DATA_LANES; i++) tx_logical[i] = $urandom();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      tx_pattern_word[p] = $urandom();
      rx_word[p]         = $urandom();
    end
    rx_marker = phy_mask_t'($urandom());
    rx_valid  = phy_mask_t'($urandom());
  endtask

  // Loads one pair of good masks, then runs traffic with the masks changing
  // and no load, which must leave the maps alone.
  task automatic apply_case(input phy_mask_t tx_set, input phy_mask_t rx_set);
    @(negedge clk);
    load    = 1'b1;
    tx_good = tx_set;
    rx_good = rx_set;
    randomize_data();
    for (int c = 0; c < 3; c++) begin
      @(negedge clk);
      load    = 1'b0;
      tx_good = phy_mask_t'($urandom());
      rx_good = phy_mask_t'($urandom());
      randomize_data();
    end
  endtask

  function automatic phy_mask_t failures_to_good(input int lanes[$]);
    phy_mask_t good;
    good = '1;
    foreach (lanes[k]) good[lanes[k]] = 1'b0;
    return good;
  endfunction

  function automatic phy_mask_t random_good(input int unsigned failures);
    phy_mask_t good;
    int        lane;
    good = '1;
    for (int f = 0; f < failures; f++) begin
      do lane = $urandom_range(NUM_PHY_LANES - 1); while (!good[lane]);
      good[lane] = 1'b0;
    end
    return good;
  endfunction

  // Every failure set of size 0 to 4 on the transmit side, each paired with
  // a random receive set of the same size.
  task automatic run_exhaustive();
    int unsigned sets;
    sets = 0;
    for (int size = 0; size <= 4; size++) begin
      int idx[4];
      for (int k = 0; k < size; k++) idx[k] = k;
      forever begin
        int lanes[$];
        for (int k = 0; k < size; k++) lanes.push_back(idx[k]);
        apply_case(failures_to_good(lanes), random_good(size));
        sets++;

        // Next combination in lexicographic order
        begin
          int k;
          k = size - 1;
          while (k >= 0 && idx[k] == NUM_PHY_LANES - size + k) k--;
          if (k < 0) break;
          idx[k]++;
          for (int j = k + 1; j < size; j++) idx[j] = idx[j-1] + 1;
        end
      end
    end
    $display("exhaustive: %0d failure sets", sets);
  endtask

  // Full width and both half widths, each with the valid flag of one
  // physical lane at a time and then random flags
  task automatic run_widths();
    phy_mask_t sets[3];
    sets[0] = failures_to_good('{3, 11});
    sets[1] = failures_to_good('{9, 10, 11, 12});
    sets[2] = failures_to_good('{0, 2, 4, 6});
    foreach (sets[k]) begin
      @(negedge clk);
      load    = 1'b1;
      rx_good = sets[k];
      tx_good = sets[k];
      randomize_data();
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        @(negedge clk);
        load = 1'b0;
        randomize_data();
        rx_valid = phy_mask_t'(1) << p;
        @(negedge clk);
        randomize_data();
        rx_valid = ~(phy_mask_t'(1) << p);
      end
      repeat (20) begin
        @(negedge clk);
        randomize_data();
      end
    end
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    randomize_data();
    @(negedge clk);
    randomize_data();
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  int unsigned random_sets = 2000;

  initial begin
    void'($value$plusargs("random_sets=%d", random_sets));
    rst_n             = 1'b0;
    load              = 1'b0;
    tx_good           = phy_mask_t'($urandom());
    rx_good           = phy_mask_t'($urandom());
    checking          = 1'b0;
    checks            = 0;
    errors            = 0;
    cycle             = 0;
    valid_checks_full = 0;
    valid_checks_half = 0;
    randomize_data();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    checking = 1'b1;

    // Traffic before any load: nothing mapped
    repeat (4) begin
      randomize_data();
      @(negedge clk);
    end

    run_widths();
    run_exhaustive();

    // Random larger failure sets, with a reset under traffic now and then
    for (int n = 0; n < random_sets; n++) begin
      apply_case(random_good($urandom_range(NUM_PHY_LANES)), random_good($urandom_range(18)));
      if ($urandom_range(49) == 0) pulse_reset();
    end

    // Access in the first cycle after a reset
    pulse_reset();
    apply_case(random_good(1), random_good(3));
    @(negedge clk);

    if (checks == 0) $error("no checks made");
    $display("valid flags checked on %0d full-width and %0d half-width cycles", valid_checks_full,
             valid_checks_half);
    if (valid_checks_full == 0 || valid_checks_half == 0) begin
      errors++;
      $error("valid flags not checked at both widths");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
