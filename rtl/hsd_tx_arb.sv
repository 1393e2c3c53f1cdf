// ============================================================================
// hsd_tx_arb.sv : weighted chunk arbiter, one or two grants
// ============================================================================

module hsd_tx_arb
  import hsd_pkg::*;
#(
    parameter int unsigned NUM_MODULES = 1
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_clear,
    input  logic [              2:0][              3:0] i_weight,
    input  logic                                        i_decide,
    input  logic [NUM_PROTOCOLS-1:0]                    i_ready,
    output logic [  NUM_MODULES-1:0][NUM_PROTOCOLS-1:0] o_grant
);

  logic [NUM_MODULES-1:0][NUM_PROTOCOLS-1:0] grant_r;

  assign o_grant = grant_r;

  if (NUM_MODULES == 1) begin : g_one

    // ========================================================================
    // Weighted round-robin
    // ========================================================================

    typedef logic [1:0] proto_t;

    function automatic proto_t proto_step(input proto_t p, input logic [1:0] step);
      logic [2:0] sum;
      sum = 3'(p) + 3'(step);
      if (sum >= 3'(NUM_PROTOCOLS)) sum = sum - 3'(NUM_PROTOCOLS);
      return sum[1:0];
    endfunction

    proto_t            turn_r;
    logic   [3:0]      left_r;

    // Padded to four entries so that no index leaves them
    logic   [3:0]      ready;
    logic   [3:0][3:0] weight;

    assign ready  = {1'b0, i_ready};
    assign weight = {4'd0, i_weight};

    // The current protocol keeps the turn while it has weight left and a
    // slot ready; otherwise the next ready protocol in order takes a fresh
    // turn.
    logic                       found;
    proto_t                     pick;
    logic   [              3:0] pick_left;
    proto_t                     turn_nxt;
    logic   [              3:0] left_nxt;
    logic   [NUM_PROTOCOLS-1:0] grant_nxt;

    always_comb begin
      found = 1'b0;
      pick  = turn_r;
      for (int k = NUM_PROTOCOLS; k >= 1; k--) begin
        if (ready[proto_step(turn_r, 2'(k))]) begin
          found = 1'b1;
          pick  = proto_step(turn_r, 2'(k));
        end
      end
      pick_left = (weight[pick] == 4'd0) ? 4'd0 : weight[pick] - 4'd1;

      turn_nxt  = turn_r;
      left_nxt  = left_r;
      grant_nxt = '0;
      if (i_decide) begin
        if (ready[turn_r] && left_r != 4'd0) begin
          left_nxt          = left_r - 4'd1;
          grant_nxt[turn_r] = 1'b1;
        end else if (found) begin
          turn_nxt        = pick;
          left_nxt        = pick_left;
          grant_nxt[pick] = 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        turn_r     <= proto_t'(NUM_PROTOCOLS - 1);
        left_r     <= '0;
        grant_r[0] <= '0;
      end else begin
        turn_r     <= turn_nxt;
        left_r     <= left_nxt;
        grant_r[0] <= grant_nxt;
      end
    end

  end else begin : g_two

    // ========================================================================
    // Allowances
    // ========================================================================

    // Up to twice the largest weight
    localparam int unsigned ALLOW_W = 5;

    typedef logic [ALLOW_W-1:0] allow_t;

    allow_t [NUM_PROTOCOLS-1:0] allow_r;
    allow_t [NUM_PROTOCOLS-1:0] weight;
    allow_t [NUM_PROTOCOLS-1:0] allow_dec;
    allow_t [NUM_PROTOCOLS-1:0] refill_keep;
    allow_t [NUM_PROTOCOLS-1:0] refill_dec;
    logic   [NUM_PROTOCOLS-1:0] above_one;
    logic   [NUM_PROTOCOLS-1:0] above_zero;

    // Refill values for both outcomes of the grant are formed from the
    // registers alone, which leaves only a select behind the offers.
    function automatic allow_t refill(input allow_t left, input allow_t weight_eff);
      logic [ALLOW_W:0] sum;
      sum = {1'b0, left} + {1'b0, weight_eff};
      return (sum > {weight_eff, 1'b0}) ? {weight_eff[ALLOW_W-2:0], 1'b0} : sum[ALLOW_W-1:0];
    endfunction

    always_comb begin
      for (int p = 0; p < NUM_PROTOCOLS; p++) begin
        weight[p]      = (i_weight[p] == 4'd0) ? allow_t'(1) : allow_t'(i_weight[p]);
        above_zero[p]  = allow_r[p] != '0;
        above_one[p]   = allow_r[p] > allow_t'(1);
        allow_dec[p]   = above_zero[p] ? allow_r[p] - allow_t'(1) : allow_r[p];
        refill_keep[p] = refill(allow_r[p], weight[p]);
        refill_dec[p]  = refill(allow_dec[p], weight[p]);
      end
    end

    // ========================================================================
    // Decision
    // ========================================================================

    // A protocol is left out only when all three offer and both others rank
    // above it. Ties rank the earlier protocol first.
    logic [NUM_PROTOCOLS-1:0] ranks_below;
    logic [NUM_PROTOCOLS-1:0] granted;
    logic [NUM_PROTOCOLS-1:0] left_above_zero;
    logic                     refill_now;

    assign ranks_below[0] = (allow_r[1] > allow_r[0]) && (allow_r[2] > allow_r[0]);
    assign ranks_below[1] = (allow_r[0] >= allow_r[1]) && (allow_r[2] > allow_r[1]);
    assign ranks_below[2] = (allow_r[0] >= allow_r[2]) && (allow_r[1] >= allow_r[2]);

    assign granted = &i_ready ? i_ready & ~ranks_below : i_ready;

    always_comb begin
      for (int p = 0; p < NUM_PROTOCOLS; p++) begin
        left_above_zero[p] = i_ready[p] && (granted[p] ? above_one[p] : above_zero[p]);
      end
    end

    assign refill_now = $countones(left_above_zero) < 2;

    allow_t [NUM_PROTOCOLS-1:0]                    allow_nxt;
    logic   [  NUM_MODULES-1:0][NUM_PROTOCOLS-1:0] grant_nxt;

    always_comb begin
      for (int p = 0; p < NUM_PROTOCOLS; p++) begin
        if (refill_now) allow_nxt[p] = granted[p] ? refill_dec[p] : refill_keep[p];
        else allow_nxt[p] = granted[p] ? allow_dec[p] : allow_r[p];
      end
    end

    // Beat 2k goes to the earlier of the two grants
    assign grant_nxt[0] = granted & ~(granted - 1'b1);
    assign grant_nxt[1] = granted & ~grant_nxt[0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        allow_r <= weight;
        grant_r <= '0;
      end else if (i_decide) begin
        allow_r <= allow_nxt;
        grant_r <= grant_nxt;
      end else begin
        grant_r <= '0;
      end
    end

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (NUM_MODULES != 1 && NUM_MODULES != 2) begin : g_modules_check
    $error("hsd_tx_arb: NUM_MODULES must be 1 or 2");
  end

  a_onehot :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(grant_r[0]))
  else $error("hsd_tx_arb: more than one grant");
  a_grant_ready :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_decide && (i_ready != '0) && !i_clear |=> (grant_r[0] != '0))
  else $error("hsd_tx_arb: a ready protocol got no grant");

  if (NUM_MODULES == 1) begin : g_one_checks
    a_turn_range :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      int'(g_one.turn_r) < NUM_PROTOCOLS)
    else $error("hsd_tx_arb: turn out of range");
  end else begin : g_two_checks
    logic [NUM_PROTOCOLS-1:0] granted_any;
    logic [NUM_PROTOCOLS-1:0] offered_r;

    assign granted_any = grant_r[0] | grant_r[NUM_MODULES-1];

    always_ff @(posedge i_clk) offered_r <= i_ready;

    if (NUM_PROTOCOLS != 3) begin : g_protocols_check
      $error("hsd_tx_arb: the two-grant ranking is written for three protocols");
    end

    a_allow_limit :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      (g_two.allow_r[0] <= 5'd30) && (g_two.allow_r[1] <= 5'd30) && (g_two.allow_r[2] <= 5'd30))
    else $error("hsd_tx_arb: allowance above twice the largest weight");
    a_two_protocols :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(
        grant_r[NUM_MODULES-1]
    ) && ((grant_r[0] & grant_r[NUM_MODULES-1]) == '0))
    else $error("hsd_tx_arb: a protocol granted both beats of a pair");
    a_beat_order :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      (grant_r[NUM_MODULES-1] != '0) |-> (grant_r[0] < grant_r[NUM_MODULES-1]))
    else $error("hsd_tx_arb: later protocol on beat 2k");
    a_grant_offered :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$past(
        i_clear
    ) |-> (granted_any & ~offered_r) == '0)
    else $error("hsd_tx_arb: grant to a protocol that offered nothing");
    a_two_offers_two_grants :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_decide && !i_clear && ($countones(
        i_ready
    ) >= 2) |=> (grant_r[NUM_MODULES-1] != '0))
    else $error("hsd_tx_arb: two protocols offered and one grant");
  end
`endif

endmodule
