// ============================================================================
// tb_hsd_tx_arb.sv : two-grant chunk arbiter testbench with rule model
// ============================================================================

module tb_hsd_tx_arb;
  import hsd_pkg::*;

  localparam int unsigned NUM_MODULES = 2;
  localparam int unsigned WAIT_BOUND = 45;
  localparam real SHARE_TOL = 0.01;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic                                        clear;
  logic [              2:0][              3:0] weight;
  logic                                        decide;
  logic [NUM_PROTOCOLS-1:0]                    ready;
  logic [  NUM_MODULES-1:0][NUM_PROTOCOLS-1:0] grant;

  hsd_tx_arb #(
      .NUM_MODULES(NUM_MODULES)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_clear (clear),
      .i_weight(weight),
      .i_decide(decide),
      .i_ready (ready),
      .o_grant (grant)
  );

  // ==========================================================================
  // Test settings and counters
  // ==========================================================================

  string                                scenario = "random";
  int unsigned                          pairs = 4000;
  int unsigned                          rounds = 8;
  int unsigned                          offer_pct = 60;
  int unsigned                          decide_pct = 80;
  int unsigned                          write_pct = 2;
  int unsigned                          clear_pct10 = 2;

  int unsigned                          errors = 0;
  int unsigned                          share_errors = 0;
  int unsigned                          checks = 0;
  int unsigned                          share_checks = 0;
  int unsigned                          pairs_decided = 0;
  int unsigned                          lone_pairs = 0;
  int unsigned                          empty_pairs = 0;
  int unsigned                          zero_weight_pairs = 0;
  int unsigned                          held_pairs = 0;
  int unsigned                          worst_wait = 0;
  int unsigned                          waits_seen = 0;

  // ==========================================================================
  // Rule model
  // ==========================================================================

  int                                   allowance             [NUM_PROTOCOLS];
  logic        [NUM_PROTOCOLS-1:0]      expect_beat           [            2];
  bit                                   weight_pending;
  logic        [              2:0][3:0] next_weight;
  bit                                   write_due = 1'b0;

  function automatic int weight_of(input logic [3:0] value);
    return (value == 4'd0) ? 1 : int'(value);
  endfunction

  function automatic void model_load();
    for (int p = 0; p < NUM_PROTOCOLS; p++) allowance[p] = weight_of(weight[p]);
    weight_pending = 1'b0;
  endfunction

  // Returns the protocols granted, in beat order, with -1 for an untagged beat
  function automatic void model_pair(input logic [NUM_PROTOCOLS-1:0] offer, output int first,
                                     output int second, output bit refilled);
    int order[$];
    int best;
    int with_left;

    for (int p = 0; p < NUM_PROTOCOLS; p++) if (offer[p]) order.push_back(p);

    // Largest allowance first, earlier protocol on a tie
    for (int i = 0; i < order.size(); i++) begin
      best = i;
      for (int j = i + 1; j < order.size(); j++) begin
        if (allowance[order[j]] > allowance[order[best]] ||
            (allowance[order[j]] == allowance[order[best]] && order[j] < order[best]))
          best = j;
      end
      if (best != i) begin
        int swap;
        swap = order[i];
        order[i] = order[best];
        order[best] = swap;
      end
    end
    while (order.size() > 2) void'(order.pop_back());

    first  = -1;
    second = -1;
    if (order.size() == 1) first = order[0];
    if (order.size() == 2) begin
      first  = (order[0] < order[1]) ? order[0] : order[1];
      second = (order[0] < order[1]) ? order[1] : order[0];
    end

    foreach (order[i]) if (allowance[order[i]] > 0) allowance[order[i]]--;

    with_left = 0;
    for (int p = 0; p < NUM_PROTOCOLS; p++) if (offer[p] && allowance[p] > 0) with_left++;
    refilled = with_left < 2;
    if (refilled) begin
      for (int p = 0; p < NUM_PROTOCOLS; p++) begin
        int limit;
        limit = 2 * weight_of(weight[p]);
        allowance[p] = allowance[p] + weight_of(weight[p]);
        if (allowance[p] > limit) allowance[p] = limit;
      end
    end
  endfunction

  function automatic logic [NUM_PROTOCOLS-1:0] onehot_of(input int protocol);
    return (protocol < 0) ? '0 : NUM_PROTOCOLS'(1) << protocol;
  endfunction

  // ==========================================================================
  // Shares from the specification
  // ==========================================================================

  function automatic real share_of(input logic [2:0][3:0] weights, input int protocol);
    int total;
    total = 0;
    for (int p = 0; p < NUM_PROTOCOLS; p++) total += weight_of(weights[p]);
    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      if (2 * weight_of(weights[p]) > total) begin
        if (p == protocol) return 0.5;
        return real'(weight_of(weights[protocol])) / (2.0 * real'(total - weight_of(weights[p])));
      end
    end
    return real'(weight_of(weights[protocol])) / real'(total);
  endfunction

  // ==========================================================================
  // Cycle driver and checks
  // ==========================================================================

  int unsigned chunks[NUM_PROTOCOLS];
  int unsigned measured_pairs;

  // Every cycle: check the grant of the previous decision against the model
  // and the pair rules, then apply the next inputs to the DUT and the model.
  task automatic cycle(input logic decide_in, input logic [NUM_PROTOCOLS-1:0] ready_in,
                       input logic clear_in);
    int first;
    int second;
    bit refilled;

    @(negedge clk);
    checks++;
    if (grant[0] !== expect_beat[0] || grant[1] !== expect_beat[1]) begin
      errors++;
      if (errors < 10)
        $error("grant %b/%b, model %b/%b", grant[0], grant[1], expect_beat[0], expect_beat[1]);
    end
    if ((grant[0] & grant[1]) != '0 || (grant[1] != '0 && grant[0] > grant[1])) begin
      errors++;
      $error("pair rule broken: beat 2k %b, beat 2k+1 %b", grant[0], grant[1]);
    end
    for (int p = 0; p < NUM_PROTOCOLS; p++) chunks[p] += int'(grant[0][p] | grant[1][p]);

    decide = decide_in;
    ready  = ready_in;
    clear  = clear_in;
    if (write_due) begin
      weight         = next_weight;
      weight_pending = 1'b1;
      write_due      = 1'b0;
    end
    expect_beat[0] = '0;
    expect_beat[1] = '0;
    if (clear_in) begin
      model_load();
    end else if (decide_in) begin
      model_pair(ready_in, first, second, refilled);
      expect_beat[0] = onehot_of(first);
      expect_beat[1] = onehot_of(second);
      pairs_decided++;
      if ($countones(ready_in) == 1) lone_pairs++;
      if (ready_in == '0) empty_pairs++;
      for (int p = 0; p < NUM_PROTOCOLS; p++)
      if (ready_in[p] && weight[p] == 4'd0 && (first == p || second == p)) zero_weight_pairs++;
      if (weight_pending && !refilled) held_pairs++;
      if (refilled) weight_pending = 1'b0;
    end
  endtask

  // The write is applied with the inputs of the next cycle
  task automatic write_weights(input logic [2:0][3:0] value);
    next_weight = value;
    write_due   = 1'b1;
  endtask

  task automatic start(input logic [2:0][3:0] value);
    @(negedge clk);
    rst_n  = 1'b0;
    weight = value;
    decide = 1'b0;
    ready  = '0;
    clear  = 1'b0;
    repeat (2) @(negedge clk);
    model_load();
    expect_beat[0] = '0;
    expect_beat[1] = '0;
    rst_n = 1'b1;
  endtask

  function automatic logic [2:0][3:0] random_weights(input int low);
    logic [2:0][3:0] value;
    for (int p = 0; p < NUM_PROTOCOLS; p++) value[p] = 4'($urandom_range(15, low));
    return value;
  endfunction

  task automatic clear_counts();
    for (int p = 0; p < NUM_PROTOCOLS; p++) chunks[p] = 0;
    measured_pairs = 0;
  endtask

  // Chunks counted here include the grant of the last pair decided
  task automatic measure(input logic [NUM_PROTOCOLS-1:0] busy, input int unsigned count);
    repeat (100) cycle(1'b1, busy, 1'b0);
    cycle(1'b1, busy, 1'b0);
    clear_counts();
    repeat (count) cycle(1'b1, busy, 1'b0);
    measured_pairs = count;
  endtask

  task automatic check_shares(input logic [2:0][3:0] weights, input real target[NUM_PROTOCOLS]);
    real share;
    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      share = real'(chunks[p]) / real'(2 * measured_pairs);
      share_checks++;
      if (share > target[p] + SHARE_TOL || share < target[p] - SHARE_TOL) begin
        share_errors++;
        $error("weights %0d:%0d:%0d, protocol %0d share %.4f, expected %.4f", weights[0],
               weights[1], weights[2], p, share, target[p]);
      end
    end
    $display("weights %0d:%0d:%0d shares %.4f %.4f %.4f over %0d pairs", weights[0], weights[1],
             weights[2], real'(chunks[0]) / real'(2 * measured_pairs),
             real'(chunks[1]) / real'(2 * measured_pairs),
             real'(chunks[2]) / real'(2 * measured_pairs), measured_pairs);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // Random offers, decisions, clears and weight writes
  task automatic run_random();
    logic [NUM_PROTOCOLS-1:0] offer;
    start(random_weights(0));
    for (int unsigned n = 0; n < pairs; n++) begin
      if ($urandom_range(99) < write_pct) write_weights(random_weights(0));
      for (int p = 0; p < NUM_PROTOCOLS; p++) offer[p] = $urandom_range(99) < offer_pct;
      cycle($urandom_range(99) < decide_pct, offer, $urandom_range(999) < clear_pct10);
    end
  endtask

  // Weight settings of the specification, with the shares it lists
  task automatic run_table();
    logic [2:0][3:0] weights[            7];
    real             listed [            7] [NUM_PROTOCOLS];
    real             target [NUM_PROTOCOLS];

    weights[0] = {4'd1, 4'd1, 4'd1};
    weights[1] = {4'd1, 4'd1, 4'd2};
    weights[2] = {4'd2, 4'd2, 4'd3};
    weights[3] = {4'd1, 4'd1, 4'd4};
    weights[4] = {4'd1, 4'd2, 4'd4};
    weights[5] = {4'd2, 4'd6, 4'd1};
    weights[6] = {4'd1, 4'd1, 4'd15};
    listed[0]  = '{0.333, 0.333, 0.333};
    listed[1]  = '{0.5, 0.25, 0.25};
    listed[2]  = '{0.429, 0.286, 0.286};
    listed[3]  = '{0.5, 0.25, 0.25};
    listed[4]  = '{0.5, 0.333, 0.167};
    listed[5]  = '{0.167, 0.5, 0.333};
    listed[6]  = '{0.5, 0.25, 0.25};

    foreach (weights[i]) begin
      start(weights[i]);
      measure('1, pairs);
      for (int p = 0; p < NUM_PROTOCOLS; p++) target[p] = share_of(weights[i], p);
      check_shares(weights[i], target);
      check_shares(weights[i], listed[i]);
    end
  endtask

  // Weights 1 to 15 at random, or 0 to 15 with +zero_weights
  task automatic run_random_weights(input int low);
    logic [2:0][3:0] value;
    real             target[NUM_PROTOCOLS];
    for (int unsigned r = 0; r < rounds; r++) begin
      value = random_weights(low);
      start(value);
      measure('1, pairs);
      for (int p = 0; p < NUM_PROTOCOLS; p++) target[p] = share_of(value, p);
      check_shares(value, target);
    end
  endtask

  // Two protocols saturated and the third idle
  task automatic run_two_busy();
    logic [              2:0][3:0] value;
    logic [NUM_PROTOCOLS-1:0]      busy;
    real                           target[NUM_PROTOCOLS];
    for (int unsigned r = 0; r < rounds; r++) begin
      value = random_weights(0);
      busy  = ~(NUM_PROTOCOLS'(1) << (r % NUM_PROTOCOLS));
      start(value);
      measure(busy, pairs);
      for (int p = 0; p < NUM_PROTOCOLS; p++) target[p] = busy[p] ? 0.5 : 0.0;
      check_shares(value, target);
    end
  endtask

  // One protocol of weight 1 offers now and then while the two others, at
  // weight 15, are saturated. The first wait starts from the allowances left
  // by one pair in which it offered alone, which is the longest wait.
  task automatic run_wait();
    logic [2:0][3:0] value;
    logic [NUM_PROTOCOLS-1:0] busy;
    int unsigned waited;
    bit first_wait;
    for (int unsigned r = 0; r < rounds; r++) begin
      int lone;
      lone = int'(r % NUM_PROTOCOLS);
      busy = ~(NUM_PROTOCOLS'(1) << lone);
      for (int p = 0; p < NUM_PROTOCOLS; p++) value[p] = (p == lone) ? 4'd1 : 4'd15;
      start(value);
      cycle(1'b1, ~busy, 1'b0);
      first_wait = 1'b1;
      for (int unsigned n = 0; n < pairs; n++) begin
        if (first_wait || $urandom_range(99) < offer_pct) begin
          waited = 0;
          first_wait = 1'b0;
          do begin
            cycle(1'b1, '1, 1'b0);
            waited++;
          end while (expect_beat[0][lone] == 1'b0 && expect_beat[1][lone] == 1'b0 &&
                     waited <= WAIT_BOUND);
          waits_seen++;
          if (waited > worst_wait) worst_wait = waited;
          share_checks++;
          if (waited > WAIT_BOUND) begin
            share_errors++;
            $error("protocol %0d waited %0d pairs", lone, waited);
          end
        end else begin
          cycle(1'b1, busy, 1'b0);
        end
      end
    end
    $display("longest wait %0d pairs over %0d waits", worst_wait, waits_seen);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    rst_n          = 1'b0;
    clear          = 1'b0;
    decide         = 1'b0;
    ready          = '0;
    weight         = '0;
    expect_beat[0] = '0;
    expect_beat[1] = '0;
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("pairs=%d", pairs));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("offer_pct=%d", offer_pct));
    void'($value$plusargs("decide_pct=%d", decide_pct));
    void'($value$plusargs("write_pct=%d", write_pct));
    void'($value$plusargs("clear_pct10=%d", clear_pct10));

    case (scenario)
      "random":         run_random();
      "table":          run_table();
      "random_weights": run_random_weights($test$plusargs("zero_weights") ? 0 : 1);
      "two_busy":       run_two_busy();
      "wait":           run_wait();
      default:          $fatal(1, "unknown scenario %s", scenario);
    endcase
    repeat (2) cycle(1'b0, '0, 1'b0);

    $display("%0d checks, %0d share and wait checks, %0d pairs, %0d lone, %0d empty", checks,
             share_checks, pairs_decided, lone_pairs, empty_pairs);
    if (scenario == "random")
      $display(
          "%0d grants at weight 0, %0d pairs with a written weight not yet in use",
          zero_weight_pairs,
          held_pairs
      );

    // A scenario must have exercised what it is named for
    if (scenario == "random" &&
        (lone_pairs == 0 || empty_pairs == 0 || zero_weight_pairs == 0 || held_pairs == 0)) begin
      errors++;
      $error("random run missed a lone, empty, weight 0 or held-write pair");
    end
    if (scenario != "random" && share_checks == 0) begin
      errors++;
      $error("no share or wait checked");
    end

    if (errors == 0 && share_errors == 0 && checks > 0 && pairs_decided > 0)
      $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors, %0d share or wait errors", errors, share_errors);
    $finish;
  end

endmodule
