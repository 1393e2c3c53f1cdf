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
  logic                             tx_fec_request;
  logic                             rx_fec_request;
  logic                             tx_ok;
  logic                             tx_half;
  logic                             rx_ok;
  logic                             rx_half;
  lane_map_t                        tx_map;
  lane_map_t                        rx_map;
  logic                             tx_fec;
  logic                             rx_fec;
  lane_idx_t                        tx_parity_lane;
  lane_idx_t                        rx_parity_lane;
  tx_pattern_e                      tx_pattern;
  data_words_t                      tx_logical;
  word_t                            tx_parity;
  phy_words_t                       tx_pattern_word;
  phy_words_t                       phy_tx_word;
  phy_words_t                       rx_word;
  phy_mask_t                        rx_marker;
  phy_mask_t                        rx_valid;
  data_words_t                      rx_logical;
  logic        [NUM_DATA_LANES-1:0] rx_logical_marker;
  logic        [NUM_DATA_LANES-1:0] rx_logical_valid;
  word_t                            rx_parity;
  logic                             rx_parity_valid;

  always #5 clk = !clk;

  hsd_lane_map u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_load               (load),
      .i_tx_good            (tx_good),
      .i_rx_good            (rx_good),
      .i_tx_fec_request     (tx_fec_request),
      .i_rx_fec_request     (rx_fec_request),
      .i_tx_modules_in_range(1'b0),
      .i_rx_modules_in_range(1'b0),
      .o_tx_ok              (tx_ok),
      .o_tx_half            (tx_half),
      .o_rx_ok              (rx_ok),
      .o_rx_half            (rx_half),
      .o_tx_map             (tx_map),
      .o_rx_map             (rx_map),
      .o_tx_fec             (tx_fec),
      .o_rx_fec             (rx_fec),
      .o_tx_parity_lane     (tx_parity_lane),
      .o_rx_parity_lane     (rx_parity_lane),
      .i_tx_pattern         (tx_pattern),
      .i_tx_logical         (tx_logical),
      .i_tx_parity          (tx_parity),
      .i_tx_pattern_word    (tx_pattern_word),
      .o_phy_tx_word        (phy_tx_word),
      .i_rx_word            (rx_word),
      .i_rx_marker          (rx_marker),
      .i_rx_valid           (rx_valid),
      .o_rx_logical         (rx_logical),
      .o_rx_marker          (rx_logical_marker),
      .o_rx_valid           (rx_logical_valid),
      .o_rx_parity          (rx_parity),
      .o_rx_parity_valid    (rx_parity_valid)
  );

  // ==========================================================================
  // Map model
  // ==========================================================================
  // Lists the good lanes of the group in order and hands them out. With FEC
  // requested, full width with the parity lane on the 17th good lane comes
  // first, then the half-width group with the parity lane on lane 8 or 17,
  // whichever is good and not in use, lane 8 first.

  typedef struct {
    bit        ok;
    bit        half;
    bit        fec;
    lane_map_t map;
    lane_idx_t parity;
  } model_map_t;

  function automatic bit in_list(input int lanes[$], input int lane);
    foreach (lanes[k]) if (lanes[k] == lane) return 1'b1;
    return 1'b0;
  endfunction

  function automatic model_map_t model_compute(input phy_mask_t good, input bit fec_request);
    model_map_t m;
    int         all_good[$];
    int         low_good[$];
    int         up_good [$];
    int         group   [$];
    int         chosen  [$];
    int         parity;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (good[p]) begin
        all_good.push_back(p);
        if (p <= 8) low_good.push_back(p);
        else up_good.push_back(p);
      end
    end

    // Half-width group and the parity lane that it leaves
    if (low_good.size() >= 8) group = low_good[0:7];
    else if (up_good.size() >= 8) group = up_good[0:7];
    parity = -1;
    if (group.size() == 8) begin
      if (good[8] && !in_list(group, 8)) parity = 8;
      else if (good[17] && !in_list(group, 17)) parity = 17;
    end

    m.ok     = 1'b1;
    m.half   = 1'b0;
    m.fec    = 1'b0;
    m.parity = NO_LANE;
    if (fec_request && all_good.size() >= 17) begin
      chosen   = all_good[0:15];
      m.fec    = 1'b1;
      m.parity = lane_idx_t'(all_good[16]);
    end else if (fec_request && parity >= 0) begin
      chosen   = group;
      m.half   = 1'b1;
      m.fec    = 1'b1;
      m.parity = lane_idx_t'(parity);
    end else if (all_good.size() >= 16) begin
      chosen = all_good[0:15];
    end else if (group.size() == 8) begin
      chosen = group;
      m.half = 1'b1;
    end else begin
      m.ok = 1'b0;
    end
    for (int i = 0; i < NUM_DATA_LANES; i++) begin
      if (i < chosen.size()) m.map[i] = lane_idx_t'(chosen[i]);
      else m.map[i] = NO_LANE;
    end
    return m;
  endfunction

  function automatic model_map_t model_reset();
    model_map_t m;
    m.ok     = 1'b0;
    m.half   = 1'b0;
    m.fec    = 1'b0;
    m.parity = NO_LANE;
    for (int i = 0; i < NUM_DATA_LANES; i++) m.map[i] = NO_LANE;
    return m;
  endfunction

  // Outcome classes, for the coverage of the choice order
  typedef enum int {
    MAP_FULL_FEC,
    MAP_HALF_FEC,
    MAP_FULL,
    MAP_HALF,
    MAP_NONE
  } outcome_e;

  function automatic outcome_e outcome_of(input model_map_t m);
    if (!m.ok) return MAP_NONE;
    if (m.fec) return m.half ? MAP_HALF_FEC : MAP_FULL_FEC;
    return m.half ? MAP_HALF : MAP_FULL;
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
  word_t                            exp_rx_parity;
  logic                             exp_rx_parity_valid;
  int unsigned                      valid_checks_full;
  int unsigned                      valid_checks_half;
  int unsigned                      parity_checks_full;
  int unsigned                      parity_checks_half;
  int unsigned                      checks;
  int unsigned                      errors;
  int unsigned                      cycle;
  bit                               checking;
  int unsigned                      outcomes            [outcome_e];

  task automatic check_eq(input string what, input logic [63:0] seen, input logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("cycle %0d: %s seen %h expected %h (tx_good %h rx_good %h, requests %b %b)", cycle,
             what, seen, expected, tx_good, rx_good, tx_fec_request, rx_fec_request);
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
      check_eq("tx_fec", 64'(tx_fec), 64'(tx_model.fec));
      check_eq("rx_fec", 64'(rx_fec), 64'(rx_model.fec));
      check_eq("tx_parity_lane", 64'(tx_parity_lane), 64'(tx_model.parity));
      check_eq("rx_parity_lane", 64'(rx_parity_lane), 64'(rx_model.parity));
      check_eq("rx_parity", 64'(rx_parity), 64'(exp_rx_parity));
      check_eq("rx_parity_valid", 64'(rx_parity_valid), 64'(exp_rx_parity_valid));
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
      // Parity lane flags that differ from the data lanes, counted by width
      if (rx_model.fec && exp_rx_parity_valid != exp_rx_valid[0]) begin
        if (rx_model.half) parity_checks_half++;
        else parity_checks_full++;
      end
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        check_eq($sformatf("phy_tx_word[%0d]", p), 64'(phy_tx_word[p]), 64'(exp_tx_word[p]));
      end
    end

    // Expected results of this edge, from the map before any load
    if (!rst_n) begin
      exp_tx_word         = '0;
      exp_rx_word         = '0;
      exp_rx_marker       = '0;
      exp_rx_valid        = '0;
      exp_rx_parity       = '0;
      exp_rx_parity_valid = 1'b0;
      tx_model            = model_reset();
      rx_model            = model_reset();
    end else begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        int logical;
        logical = -1;
        for (int i = 0; i < NUM_DATA_LANES; i++) begin
          if (tx_model.map[i] == lane_idx_t'(p)) logical = i;
        end
        if (tx_pattern == PAT_FLIT && logical >= 0) exp_tx_word[p] = tx_logical[logical];
        else if (tx_pattern == PAT_FLIT && tx_model.parity == lane_idx_t'(p)) begin
          exp_tx_word[p] = tx_parity;
        end else exp_tx_word[p] = tx_pattern_word[p];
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
      if (rx_model.parity != NO_LANE) begin
        exp_rx_parity       = rx_word[rx_model.parity];
        exp_rx_parity_valid = rx_valid[rx_model.parity];
      end else begin
        exp_rx_parity       = '0;
        exp_rx_parity_valid = 1'b0;
      end
      if (load) begin
        tx_model = model_compute(tx_good, tx_fec_request);
        rx_model = model_compute(rx_good, rx_fec_request);
        outcomes[outcome_of(tx_model)]++;
        outcomes[outcome_of(rx_model)]++;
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
    tx_parity = $urandom();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      tx_pattern_word[p] = $urandom();
      rx_word[p]         = $urandom();
    end
    rx_marker = phy_mask_t'($urandom());
    rx_valid  = phy_mask_t'($urandom());
  endtask

  // Loads one pair of good masks and requests, then runs traffic with them
  // changing and no load, which must leave the maps alone.
  task automatic apply_case(input phy_mask_t tx_set, input phy_mask_t rx_set, input bit tx_request,
                            input bit rx_request);
    @(negedge clk);
    load           = 1'b1;
    tx_good        = tx_set;
    rx_good        = rx_set;
    tx_fec_request = tx_request;
    rx_fec_request = rx_request;
    randomize_data();
    for (int c = 0; c < 3; c++) begin
      @(negedge clk);
      load           = 1'b0;
      tx_good        = phy_mask_t'($urandom());
      rx_good        = phy_mask_t'($urandom());
      tx_fec_request = $urandom();
      rx_fec_request = $urandom();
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
        apply_case(failures_to_good(lanes), random_good(size), $urandom(), $urandom());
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

  // Every set of up to two failed lanes in both directions, with each
  // combination of the two requests. The receive side takes the mirror image
  // of the transmit set, so that the two maps differ and each direction
  // still sees every set.
  int unsigned fec_sets;
  int unsigned fec_kept;

  function automatic phy_mask_t mirror(input phy_mask_t good);
    phy_mask_t mirrored;
    for (int p = 0; p < NUM_PHY_LANES; p++) mirrored[p] = good[NUM_PHY_LANES-1-p];
    return mirrored;
  endfunction

  task automatic run_fec_set(input int lanes[$]);
    phy_mask_t good;
    good = failures_to_good(lanes);
    for (int requests = 0; requests < 4; requests++) begin
      apply_case(good, mirror(good), requests[0], requests[1]);
      if (requests[1] && rx_model.fec) fec_kept++;
    end
    fec_sets++;
  endtask

  task automatic run_fec_sets();
    int no_lanes[$];
    fec_sets = 0;
    fec_kept = 0;
    run_fec_set(no_lanes);
    for (int first = 0; first < NUM_PHY_LANES; first++) begin
      run_fec_set('{first});
      for (int second = first + 1; second < NUM_PHY_LANES; second++) run_fec_set('{first, second});
    end
    $display("fec sets: %0d failure sets, FEC in effect in %0d of %0d with the receive request",
             fec_sets, fec_kept, 2 * fec_sets);
    if (fec_sets != 1 + NUM_PHY_LANES + NUM_PHY_LANES * (NUM_PHY_LANES - 1) / 2) begin
      errors++;
      $error("fec sets: %0d failure sets run", fec_sets);
    end
  endtask

  // Lanes 3 and 12 dead with FEC requested: half width with FEC on the lower
  // group, the parity lane on lane 17, checked against fixed values
  task automatic run_two_halves();
    phy_mask_t good;
    good = failures_to_good('{3, 12});
    apply_case(good, good, 1'b1, 1'b1);
    check_eq("lanes 3 and 12: tx_ok, tx_half, tx_fec", 64'({tx_ok, tx_half, tx_fec}), 64'(3'b111));
    check_eq("lanes 3 and 12: rx_ok, rx_half, rx_fec", 64'({rx_ok, rx_half, rx_fec}), 64'(3'b111));
    check_eq("lanes 3 and 12: tx_parity_lane", 64'(tx_parity_lane), 64'(17));
    check_eq("lanes 3 and 12: rx_parity_lane", 64'(rx_parity_lane), 64'(17));
    for (int i = 0; i < NUM_HALF_LANES; i++) begin
      check_eq($sformatf("lanes 3 and 12: rx_map[%0d]", i), 64'(rx_map[i]), 64'(i < 3 ? i : i + 1));
    end
  endtask

  // Full width and both half widths, without and with FEC and with the
  // parity lane on each of its lanes, each with the valid flag of one
  // physical lane at a time and then random flags
  task automatic run_widths();
    phy_mask_t sets    [9];
    bit        requests[9];
    sets[0]  = failures_to_good('{3, 11});
    sets[1]  = failures_to_good('{9, 10, 11, 12});
    sets[2]  = failures_to_good('{0, 2, 4, 6});
    sets[3]  = '1;
    sets[4]  = failures_to_good('{5});
    sets[5]  = failures_to_good('{3, 12});
    sets[6]  = failures_to_good('{9, 10});
    sets[7]  = failures_to_good('{0, 2, 4, 6});
    sets[8]  = failures_to_good('{0, 2, 4, 6, 8});
    requests = '{0, 0, 0, 1, 1, 1, 1, 1, 1};
    foreach (sets[k]) begin
      @(negedge clk);
      load           = 1'b1;
      rx_good        = sets[k];
      tx_good        = sets[k];
      tx_fec_request = requests[k];
      rx_fec_request = requests[k];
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
    rst_n              = 1'b0;
    load               = 1'b0;
    tx_good            = phy_mask_t'($urandom());
    rx_good            = phy_mask_t'($urandom());
    tx_fec_request     = $urandom();
    rx_fec_request     = $urandom();
    checking           = 1'b0;
    checks             = 0;
    errors             = 0;
    cycle              = 0;
    valid_checks_full  = 0;
    valid_checks_half  = 0;
    parity_checks_full = 0;
    parity_checks_half = 0;
    for (int k = 0; k <= int'(MAP_NONE); k++) outcomes[outcome_e'(k)] = 0;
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
    run_two_halves();
    run_fec_sets();
    run_exhaustive();

    // Random larger failure sets, with a reset under traffic now and then
    for (int n = 0; n < random_sets; n++) begin
      apply_case(random_good($urandom_range(NUM_PHY_LANES)), random_good($urandom_range(18)),
                 $urandom(), $urandom());
      if ($urandom_range(49) == 0) pulse_reset();
    end

    // Access in the first cycle after a reset
    pulse_reset();
    apply_case(random_good(1), random_good(3), 1'b1, 1'b0);
    @(negedge clk);

    if (checks == 0) $error("no checks made");
    $display("valid flags checked on %0d full-width and %0d half-width cycles", valid_checks_full,
             valid_checks_half);
    if (valid_checks_full == 0 || valid_checks_half == 0) begin
      errors++;
      $error("valid flags not checked at both widths");
    end
    $display("parity lane flags checked on %0d full-width and %0d half-width cycles",
             parity_checks_full, parity_checks_half);
    if (parity_checks_full == 0 || parity_checks_half == 0) begin
      errors++;
      $error("parity lane flags not checked at both widths");
    end
    for (int k = 0; k <= int'(MAP_NONE); k++) begin
      outcome_e outcome;
      outcome = outcome_e'(k);
      $display("maps loaded with outcome %s: %0d", outcome.name(), outcomes[outcome]);
      if (outcomes[outcome] == 0) begin
        errors++;
        $error("no map loaded with outcome %s", outcome.name());
      end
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
