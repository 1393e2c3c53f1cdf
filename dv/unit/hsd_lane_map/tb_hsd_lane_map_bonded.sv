// ============================================================================
// tb_hsd_lane_map_bonded.sv : lane map testbench of the two-module build
// ============================================================================

module tb_hsd_lane_map_bonded;
  import hsd_pkg::*;

  localparam int unsigned NUM_MODULES = 2;
  localparam int unsigned NUM_LOGICAL = NUM_MODULES * NUM_DATA_LANES;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam lane_idx_t NO_LANE = '1;
  localparam int unsigned MAX_FAILURES = 3;

  typedef phy_mask_t [NUM_MODULES-1:0] bond_mask_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          load;
  bond_mask_t                    tx_good;
  bond_mask_t                    rx_good;
  logic                          tx_fec_request;
  logic                          rx_fec_request;
  logic                          tx_in_range;
  logic                          rx_in_range;
  logic                          tx_ok;
  logic                          tx_half;
  logic                          rx_ok;
  logic                          rx_half;
  lane_map_t   [NUM_MODULES-1:0] tx_map;
  lane_map_t   [NUM_MODULES-1:0] rx_map;
  logic                          tx_fec;
  logic                          rx_fec;
  lane_idx_t   [NUM_MODULES-1:0] tx_parity_lane;
  lane_idx_t   [NUM_MODULES-1:0] rx_parity_lane;
  tx_pattern_e                   tx_pattern;
  data_words_t [NUM_MODULES-1:0] tx_logical;
  word_t       [NUM_MODULES-1:0] tx_parity;
  phy_words_t  [NUM_MODULES-1:0] tx_pattern_word;
  phy_words_t  [NUM_MODULES-1:0] phy_tx_word;
  phy_words_t  [NUM_MODULES-1:0] rx_word;
  bond_mask_t                    rx_marker;
  bond_mask_t                    rx_valid;
  data_words_t [NUM_MODULES-1:0] rx_logical;
  logic        [NUM_LOGICAL-1:0] rx_logical_marker;
  logic        [NUM_LOGICAL-1:0] rx_logical_valid;
  word_t       [NUM_MODULES-1:0] rx_parity;
  logic                          rx_parity_valid;

  always #5 clk = !clk;

  hsd_lane_map #(
      .NUM_MODULES(NUM_MODULES)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_load               (load),
      .i_tx_good            (tx_good),
      .i_rx_good            (rx_good),
      .i_tx_fec_request     (tx_fec_request),
      .i_rx_fec_request     (rx_fec_request),
      .i_tx_modules_in_range(tx_in_range),
      .i_rx_modules_in_range(rx_in_range),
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
  // Each module is judged alone by the single-module table, with lists of
  // its good lanes. The link takes the first entry of the bonded order that
  // the two modules allow, module 0 before module 1.

  typedef enum int {
    CLASS_FEC_ROOM,
    CLASS_FULL,
    CLASS_HALF,
    CLASS_FAILED
  } class_e;

  localparam int unsigned NUM_CLASSES = 4;

  typedef struct {
    int all_good[$];
    int group[$];
    int half_parity;
  } module_lanes_t;

  typedef struct {
    bit [NUM_MODULES-1:0] ok;
    bit                   half;
    bit                   fec;
    int                   width;
    lane_map_t            map[NUM_MODULES];
    lane_idx_t            parity[NUM_MODULES];
  } model_map_t;

  function automatic bit in_list(input int lanes[$], input int lane);
    foreach (lanes[k]) if (lanes[k] == lane) return 1'b1;
    return 1'b0;
  endfunction

  function automatic module_lanes_t module_lanes(input phy_mask_t good);
    module_lanes_t lanes;
    int            low_good[$];
    int            up_good [$];
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (good[p]) begin
        lanes.all_good.push_back(p);
        if (p <= 8) low_good.push_back(p);
        else up_good.push_back(p);
      end
    end
    if (low_good.size() >= 8) lanes.group = low_good[0:7];
    else if (up_good.size() >= 8) lanes.group = up_good[0:7];
    lanes.half_parity = -1;
    if (lanes.group.size() == 8) begin
      if (good[8] && !in_list(lanes.group, 8)) lanes.half_parity = 8;
      else if (good[17] && !in_list(lanes.group, 17)) lanes.half_parity = 17;
    end
    return lanes;
  endfunction

  // Whether a module can carry 16 or 8 lanes of the link, with or without FEC
  function automatic bit module_allows(input module_lanes_t lanes, input int width, input bit fec);
    if (width == 16) return lanes.all_good.size() >= (fec ? 17 : 16);
    return lanes.group.size() == 8 && (!fec || lanes.half_parity >= 0);
  endfunction

  function automatic class_e class_of(input phy_mask_t good);
    module_lanes_t lanes;
    lanes = module_lanes(good);
    if (lanes.all_good.size() >= 17) return CLASS_FEC_ROOM;
    if (lanes.all_good.size() == 16) return CLASS_FULL;
    if (lanes.group.size() == 8) return CLASS_HALF;
    return CLASS_FAILED;
  endfunction

  function automatic model_map_t model_reset();
    model_map_t m;
    m.ok    = '0;
    m.half  = 1'b0;
    m.fec   = 1'b0;
    m.width = 0;
    for (int k = 0; k < NUM_MODULES; k++) begin
      m.parity[k] = NO_LANE;
      for (int i = 0; i < NUM_DATA_LANES; i++) m.map[k][i] = NO_LANE;
    end
    return m;
  endfunction

  function automatic model_map_t model_compute(input bond_mask_t good, input bit fec_request,
                                               input bit in_range);
    model_map_t    m;
    module_lanes_t lanes [NUM_MODULES];
    int            widths[          3] = '{32, 16, 8};
    bit            found;
    m = model_reset();
    for (int k = 0; k < NUM_MODULES; k++) lanes[k] = module_lanes(good[k]);

    // Bonded order: FEC entries first when requested
    found = 1'b0;
    for (int pass = 0; pass < 2 && !found; pass++) begin
      bit fec;
      fec = (pass == 0);
      if (fec && !fec_request) continue;
      foreach (widths[w]) begin
        if (found) break;
        if (widths[w] == 32) begin
          if (in_range && module_allows(
                  lanes[0], 16, fec
              ) && module_allows(
                  lanes[1], 16, fec
              )) begin
            m.ok  = '1;
            found = 1'b1;
          end
        end else begin
          for (int k = 0; k < NUM_MODULES && !found; k++) begin
            if (module_allows(lanes[k], widths[w], fec)) begin
              m.ok[k] = 1'b1;
              found   = 1'b1;
            end
          end
        end
        if (found) begin
          m.width = widths[w];
          m.fec   = fec;
          m.half  = (widths[w] == 8);
        end
      end
    end

    // Lanes of every module in use
    for (int k = 0; k < NUM_MODULES; k++) begin
      if (!m.ok[k]) continue;
      for (int i = 0; i < NUM_DATA_LANES; i++) begin
        if (m.half && i < 8) m.map[k][i] = lane_idx_t'(lanes[k].group[i]);
        else if (!m.half) m.map[k][i] = lane_idx_t'(lanes[k].all_good[i]);
      end
      if (m.fec && m.half) m.parity[k] = lane_idx_t'(lanes[k].half_parity);
      else if (m.fec) m.parity[k] = lane_idx_t'(lanes[k].all_good[16]);
    end
    return m;
  endfunction

  // Lane stage slot of a module: its own at 32 lanes, slot 0 otherwise
  function automatic int slot_of(input model_map_t m, input int module_index);
    return (m.width == 32) ? module_index : 0;
  endfunction

  // Outcomes counted for the coverage of the order
  typedef enum int {
    OUT_32_FEC,
    OUT_16_FEC_M0,
    OUT_16_FEC_M1,
    OUT_8_FEC_M0,
    OUT_8_FEC_M1,
    OUT_32,
    OUT_16_M0,
    OUT_16_M1,
    OUT_8_M0,
    OUT_8_M1,
    OUT_NONE
  } outcome_e;

  function automatic outcome_e outcome_of(input model_map_t m);
    int base;
    if (m.ok == '0) return OUT_NONE;
    if (m.width == 32) return m.fec ? OUT_32_FEC : OUT_32;
    base = m.fec ? int'(OUT_16_FEC_M0) : int'(OUT_16_M0);
    if (m.half) base += 2;
    return outcome_e'(base + (m.ok[1] ? 1 : 0));
  endfunction

  // ==========================================================================
  // Checker
  // ==========================================================================

  model_map_t                    tx_model;
  model_map_t                    rx_model;
  phy_words_t  [NUM_MODULES-1:0] exp_tx_word;
  data_words_t [NUM_MODULES-1:0] exp_rx_word;
  logic        [NUM_LOGICAL-1:0] exp_rx_marker;
  logic        [NUM_LOGICAL-1:0] exp_rx_valid;
  word_t       [NUM_MODULES-1:0] exp_rx_parity;
  logic                          exp_rx_parity_valid;
  int unsigned                   checks;
  int unsigned                   errors;
  int unsigned                   cycle;
  bit                            checking;
  int unsigned                   outcomes            [outcome_e];

  localparam int unsigned CHECK_W = 2048;

  task automatic check_eq(input string what, input logic [CHECK_W-1:0] seen,
                          input logic [CHECK_W-1:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error(
          "cycle %0d: %s seen %0h expected %0h (tx_good %h rx_good %h, requests %b %b, range %b %b)",
          cycle, what, seen, expected, tx_good, rx_good, tx_fec_request, rx_fec_request,
          tx_in_range, rx_in_range);
    end
  endtask

  function automatic logic [CHECK_W-1:0] packed_map(input model_map_t m);
    lane_map_t [NUM_MODULES-1:0] map;
    for (int k = 0; k < NUM_MODULES; k++) map[k] = m.map[k];
    return CHECK_W'(map);
  endfunction

  function automatic logic [CHECK_W-1:0] packed_parity(input model_map_t m);
    lane_idx_t [NUM_MODULES-1:0] parity;
    for (int k = 0; k < NUM_MODULES; k++) parity[k] = m.parity[k];
    return CHECK_W'(parity);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (checking) begin
      // Outputs registered at the previous edge
      check_eq("tx_ok", CHECK_W'(tx_ok), CHECK_W'(tx_model.ok != '0));
      check_eq("tx_half", CHECK_W'(tx_half), CHECK_W'(tx_model.half));
      check_eq("tx_fec", CHECK_W'(tx_fec), CHECK_W'(tx_model.fec));
      check_eq("rx_ok", CHECK_W'(rx_ok), CHECK_W'(rx_model.ok != '0));
      check_eq("rx_half", CHECK_W'(rx_half), CHECK_W'(rx_model.half));
      check_eq("rx_fec", CHECK_W'(rx_fec), CHECK_W'(rx_model.fec));
      check_eq("tx_map", CHECK_W'(tx_map), packed_map(tx_model));
      check_eq("rx_map", CHECK_W'(rx_map), packed_map(rx_model));
      check_eq("tx_parity_lane", CHECK_W'(tx_parity_lane), packed_parity(tx_model));
      check_eq("rx_parity_lane", CHECK_W'(rx_parity_lane), packed_parity(rx_model));
      check_eq("phy_tx_word", CHECK_W'(phy_tx_word), CHECK_W'(exp_tx_word));
      check_eq("rx_logical", CHECK_W'(rx_logical), CHECK_W'(exp_rx_word));
      check_eq("rx_marker", CHECK_W'(rx_logical_marker), CHECK_W'(exp_rx_marker));
      check_eq("rx_valid", CHECK_W'(rx_logical_valid), CHECK_W'(exp_rx_valid));
      check_eq("rx_parity", CHECK_W'(rx_parity), CHECK_W'(exp_rx_parity));
      check_eq("rx_parity_valid", CHECK_W'(rx_parity_valid), CHECK_W'(exp_rx_parity_valid));
    end

    // Expected results of this edge, from the map before any load
    if (!rst_n) begin
      exp_tx_word         = '0;
      exp_rx_word         = '0;
      exp_rx_marker       = '0;
      exp_rx_valid        = '0;
      exp_rx_parity       = '0;
      exp_rx_parity_valid = '0;
      tx_model            = model_reset();
      rx_model            = model_reset();
    end else begin
      for (int k = 0; k < NUM_MODULES; k++) begin
        int slot;
        slot = slot_of(tx_model, k);
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          int logical;
          logical = -1;
          for (int i = 0; i < NUM_DATA_LANES; i++) begin
            if (tx_model.map[k][i] == lane_idx_t'(p)) logical = i;
          end
          if (tx_pattern == PAT_FLIT && logical >= 0) exp_tx_word[k][p] = tx_logical[slot][logical];
          else if (tx_pattern == PAT_FLIT && tx_model.parity[k] == lane_idx_t'(p)) begin
            exp_tx_word[k][p] = tx_parity[slot];
          end else exp_tx_word[k][p] = tx_pattern_word[k][p];
        end
      end
      exp_rx_word         = '0;
      exp_rx_marker       = '0;
      exp_rx_valid        = '0;
      exp_rx_parity       = '0;
      exp_rx_parity_valid = rx_model.fec;
      for (int k = 0; k < NUM_MODULES; k++) begin
        int slot;
        if (!rx_model.ok[k]) continue;
        slot = slot_of(rx_model, k);
        for (int i = 0; i < NUM_DATA_LANES; i++) begin
          if (rx_model.map[k][i] != NO_LANE) begin
            exp_rx_word[slot][i] = rx_word[k][rx_model.map[k][i]];
            exp_rx_marker[slot*NUM_DATA_LANES+i] = rx_marker[k][rx_model.map[k][i]];
            exp_rx_valid[slot*NUM_DATA_LANES+i] = rx_valid[k][rx_model.map[k][i]];
          end
        end
        if (rx_model.parity[k] != NO_LANE) begin
          exp_rx_parity[slot] = rx_word[k][rx_model.parity[k]];
          exp_rx_parity_valid &= rx_valid[k][rx_model.parity[k]];
        end
      end
      if (load) begin
        tx_model = model_compute(tx_good, tx_fec_request, tx_in_range);
        rx_model = model_compute(rx_good, rx_fec_request, rx_in_range);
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
    for (int k = 0; k < NUM_MODULES; k++) begin
      for (int i = 0; i < NUM_DATA_LANES; i++) tx_logical[k][i] = $urandom();
      tx_parity[k] = $urandom();
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        tx_pattern_word[k][p] = $urandom();
        rx_word[k][p]         = $urandom();
      end
      rx_marker[k] = phy_mask_t'($urandom());
      rx_valid[k]  = phy_mask_t'($urandom());
    end
  endtask

  // Loads both directions, then runs traffic with the inputs changing and no
  // load, which must leave the maps alone.
  task automatic apply_case(input bond_mask_t tx_set, input bond_mask_t rx_set,
                            input bit tx_request, input bit rx_request, input bit tx_range,
                            input bit rx_range);
    @(negedge clk);
    load           = 1'b1;
    tx_good        = tx_set;
    rx_good        = rx_set;
    tx_fec_request = tx_request;
    rx_fec_request = rx_request;
    tx_in_range    = tx_range;
    rx_in_range    = rx_range;
    randomize_data();
    for (int c = 0; c < 2; c++) begin
      @(negedge clk);
      load           = 1'b0;
      tx_good        = bond_mask_t'({$urandom(), $urandom()});
      rx_good        = bond_mask_t'({$urandom(), $urandom()});
      tx_fec_request = $urandom();
      rx_fec_request = $urandom();
      tx_in_range    = $urandom();
      rx_in_range    = $urandom();
      randomize_data();
    end
  endtask

  function automatic phy_mask_t failures_to_good(input int lanes[$]);
    phy_mask_t good;
    good = '1;
    foreach (lanes[k]) good[lanes[k]] = 1'b0;
    return good;
  endfunction

  // Fails a random choice of count lanes among first to last
  function automatic phy_mask_t fail_random(input phy_mask_t good, input int first, input int last,
                                            input int count);
    int lane;
    for (int f = 0; f < count; f++) begin
      do lane = $urandom_range(last, first); while (!good[lane]);
      good[lane] = 1'b0;
    end
    return good;
  endfunction

  // A random good set of one module in the class asked for
  function automatic phy_mask_t random_of_class(input class_e wanted);
    phy_mask_t good;
    int        group_failures;
    good = '1;
    case (wanted)
      CLASS_FEC_ROOM: good = fail_random(good, 0, NUM_PHY_LANES - 1, $urandom_range(1));
      CLASS_FULL: good = fail_random(good, 0, NUM_PHY_LANES - 1, 2);
      CLASS_HALF: begin
        group_failures = $urandom_range(1);
        if ($urandom_range(1)) begin
          good = fail_random(good, 0, 8, group_failures);
          good = fail_random(good, 9, 17, $urandom_range(9, 3 - group_failures));
        end else begin
          good = fail_random(good, 9, 17, group_failures);
          good = fail_random(good, 0, 8, $urandom_range(9, 3 - group_failures));
        end
      end
      default: begin
        good = fail_random(good, 0, 8, $urandom_range(9, 2));
        good = fail_random(good, 9, 17, $urandom_range(9, 2));
      end
    endcase
    if (class_of(good) != wanted) begin
      errors++;
      $error("class generator: %h is not of class %s", good, wanted.name());
    end
    return good;
  endfunction

  function automatic phy_mask_t random_pattern();
    return fail_random('1, 0, NUM_PHY_LANES - 1, $urandom_range(MAX_FAILURES));
  endfunction

  // Every failure pattern of up to three lanes in each module, against every
  // class of the other module, with each pair of requests. The receive side
  // takes the pattern in the other module, so both directions see every
  // pattern in both modules. in_range holds for both directions; a value of
  // 2 draws it at random for each case.
  int unsigned pattern_cases;
  int unsigned pattern_count;
  int unsigned pattern_classes[NUM_MODULES][NUM_CLASSES];

  task automatic run_pattern(input phy_mask_t pattern, input int in_range);
    for (int k = 0; k < NUM_MODULES; k++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int requests = 0; requests < 4; requests++) begin
          bond_mask_t tx_set;
          bond_mask_t rx_set;
          bit         tx_range;
          bit         rx_range;
          tx_set[k]   = pattern;
          tx_set[1-k] = random_of_class(class_e'(c));
          rx_set[1-k] = pattern;
          rx_set[k]   = random_of_class(class_e'(c));
          tx_range    = (in_range == 2) ? 1'($urandom()) : 1'(in_range);
          rx_range    = (in_range == 2) ? 1'($urandom()) : 1'(in_range);
          apply_case(tx_set, rx_set, requests[0], requests[1], tx_range, rx_range);
          pattern_cases++;
        end
        pattern_classes[k][c]++;
      end
    end
    pattern_count++;
  endtask

  task automatic run_patterns(input int in_range);
    pattern_cases = 0;
    pattern_count = 0;
    for (int k = 0; k < NUM_MODULES; k++) begin
      for (int c = 0; c < NUM_CLASSES; c++) pattern_classes[k][c] = 0;
    end
    for (int size = 0; size <= MAX_FAILURES; size++) begin
      int idx[MAX_FAILURES];
      for (int k = 0; k < size; k++) idx[k] = k;
      forever begin
        int lanes[$];
        for (int k = 0; k < size; k++) lanes.push_back(idx[k]);
        run_pattern(failures_to_good(lanes), in_range);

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

    // 1 + 18 + 153 + 816 patterns of up to three failures
    $display("patterns: %0d failure patterns in %0d cases", pattern_count, pattern_cases);
    if (pattern_count != 988 || pattern_cases != 988 * NUM_MODULES * NUM_CLASSES * 4) begin
      errors++;
      $error("patterns: %0d patterns and %0d cases run", pattern_count, pattern_cases);
    end
    for (int k = 0; k < NUM_MODULES; k++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (pattern_classes[k][c] != pattern_count) begin
          errors++;
          $error("patterns: module %0d met class %0d with only %0d patterns", k, c,
                 pattern_classes[k][c]);
        end
      end
    end
  endtask

  // A module carries the link when its logical lane 0 is mapped
  function automatic logic [NUM_MODULES-1:0] modules_in_use(input lane_map_t [NUM_MODULES-1:0] map);
    logic [NUM_MODULES-1:0] in_use;
    for (int k = 0; k < NUM_MODULES; k++) in_use[k] = (map[k][0] != NO_LANE);
    return in_use;
  endfunction

  // Fixed cases, checked against values written out by hand
  task automatic check_fixed(input string what, input logic [NUM_MODULES-1:0] ok, input logic half,
                             input logic fec);
    check_eq({what, ": tx_ok"}, CHECK_W'(tx_ok), CHECK_W'(ok != '0));
    check_eq({what, ": tx modules"}, CHECK_W'(modules_in_use(tx_map)), CHECK_W'(ok));
    check_eq({what, ": tx_half"}, CHECK_W'(tx_half), CHECK_W'(half));
    check_eq({what, ": tx_fec"}, CHECK_W'(tx_fec), CHECK_W'(fec));
    check_eq({what, ": rx_ok"}, CHECK_W'(rx_ok), CHECK_W'(ok != '0));
    check_eq({what, ": rx modules"}, CHECK_W'(modules_in_use(rx_map)), CHECK_W'(ok));
    check_eq({what, ": rx_half"}, CHECK_W'(rx_half), CHECK_W'(half));
    check_eq({what, ": rx_fec"}, CHECK_W'(rx_fec), CHECK_W'(fec));
  endtask

  task automatic run_fixed();
    bond_mask_t set;

    // Module 0 half after three failures in its lower group, module 1 whole
    set = '{'1, failures_to_good('{0, 1, 2})};
    apply_case(set, set, 1'b0, 1'b0, 1'b0, 1'b0);
    check_fixed("module 0 half, beyond range", 2'b10, 1'b0, 1'b0);
    check_eq("module 0 half, beyond range: tx_map[1][15]", CHECK_W'(tx_map[1][15]), CHECK_W'(15));
    apply_case(set, set, 1'b1, 1'b1, 1'b0, 1'b0);
    check_fixed("module 0 half, beyond range, FEC", 2'b10, 1'b0, 1'b1);
    check_eq("module 0 half, beyond range, FEC: tx_parity_lane[1]", CHECK_W'(tx_parity_lane[1]),
             CHECK_W'(16));
    apply_case(set, set, 1'b0, 1'b0, 1'b1, 1'b1);
    check_fixed("module 0 half, in range", 2'b10, 1'b0, 1'b0);

    // Both whole
    set = '{'1, '1};
    apply_case(set, set, 1'b1, 1'b1, 1'b1, 1'b1);
    check_fixed("both whole, in range, FEC", 2'b11, 1'b0, 1'b1);
    apply_case(set, set, 1'b0, 1'b0, 1'b0, 1'b0);
    check_fixed("both whole, beyond range", 2'b01, 1'b0, 1'b0);

    // 16 good lanes each: FEC only at half width, on module 0
    set = '{failures_to_good('{4, 13}), failures_to_good('{3, 12})};
    apply_case(set, set, 1'b1, 1'b1, 1'b1, 1'b1);
    check_fixed("16 good lanes each, FEC", 2'b01, 1'b1, 1'b1);
    check_eq("16 good lanes each, FEC: rx_parity_lane[0]", CHECK_W'(rx_parity_lane[0]),
             CHECK_W'(17));
    apply_case(set, set, 1'b0, 1'b0, 1'b1, 1'b1);
    check_fixed("16 good lanes each", 2'b11, 1'b0, 1'b0);

    // Neither module has a group
    set = '{failures_to_good('{0, 1, 9, 10}), failures_to_good('{2, 3, 15, 16})};
    apply_case(set, set, 1'b1, 1'b1, 1'b1, 1'b1);
    check_fixed("no group", 2'b00, 1'b0, 1'b0);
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

  int unsigned random_pairs = 2000;
  int          in_range = 2;

  initial begin
    void'($value$plusargs("random_pairs=%d", random_pairs));
    void'($value$plusargs("in_range=%d", in_range));
    rst_n          = 1'b0;
    load           = 1'b0;
    tx_good        = bond_mask_t'({$urandom(), $urandom()});
    rx_good        = bond_mask_t'({$urandom(), $urandom()});
    tx_fec_request = $urandom();
    rx_fec_request = $urandom();
    tx_in_range    = $urandom();
    rx_in_range    = $urandom();
    checking       = 1'b0;
    checks         = 0;
    errors         = 0;
    cycle          = 0;
    for (int k = 0; k <= int'(OUT_NONE); k++) outcomes[outcome_e'(k)] = 0;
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

    run_fixed();
    run_patterns(in_range);

    // Random pairs of patterns of up to three failures, with random requests
    // and range, and a reset under traffic now and then
    for (int n = 0; n < random_pairs; n++) begin
      bond_mask_t tx_set;
      bond_mask_t rx_set;
      tx_set = '{random_pattern(), random_pattern()};
      rx_set = '{random_pattern(), random_pattern()};
      apply_case(tx_set, rx_set, $urandom(), $urandom(), $urandom(), $urandom());
      if ($urandom_range(49) == 0) pulse_reset();
    end

    // Access in the first cycle after a reset
    pulse_reset();
    apply_case('{random_pattern(), random_pattern()}, '{random_pattern(), random_pattern()}, 1'b1,
               1'b0, 1'b1, 1'b0);
    @(negedge clk);

    if (checks == 0) $error("no checks made");
    for (int k = 0; k <= int'(OUT_NONE); k++) begin
      outcome_e outcome;
      outcome = outcome_e'(k);
      $display("maps loaded with outcome %s: %0d", outcome.name(), outcomes[outcome]);
      if (outcomes[outcome] == 0 && !(in_range == 0 && (outcome == OUT_32 ||
                                                        outcome == OUT_32_FEC))) begin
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
