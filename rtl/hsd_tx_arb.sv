// ============================================================================
// hsd_tx_arb.sv : weighted round-robin chunk arbiter
// ============================================================================

module hsd_tx_arb
  import hsd_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic [              2:0][3:0] i_weight,
    input  logic                          i_decide,
    input  logic [NUM_PROTOCOLS-1:0]      i_ready,
    output logic [NUM_PROTOCOLS-1:0]      o_grant
);

  typedef logic [1:0] proto_t;

  function automatic proto_t proto_step(input proto_t p, input logic [1:0] step);
    logic [2:0] sum;
    sum = 3'(p) + 3'(step);
    if (sum >= 3'(NUM_PROTOCOLS)) sum = sum - 3'(NUM_PROTOCOLS);
    return sum[1:0];
  endfunction

  proto_t                          turn_r;
  logic   [              3:0]      left_r;
  logic   [NUM_PROTOCOLS-1:0]      grant_r;

  // ==========================================================================
  // Decision
  // ==========================================================================

  // Padded to four entries so that no index leaves them
  logic   [              3:0]      ready;
  logic   [              3:0][3:0] weight;

  assign ready  = {1'b0, i_ready};
  assign weight = {4'd0, i_weight};

  // The current protocol keeps the turn while it has weight left and a slot
  // ready; otherwise the next ready protocol in order takes a fresh turn.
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
      turn_r  <= proto_t'(NUM_PROTOCOLS - 1);
      left_r  <= '0;
      grant_r <= '0;
    end else begin
      turn_r  <= turn_nxt;
      left_r  <= left_nxt;
      grant_r <= grant_nxt;
    end
  end

  assign o_grant = grant_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(grant_r))
  else $error("hsd_tx_arb: more than one grant");
  a_turn_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(turn_r) < NUM_PROTOCOLS)
  else $error("hsd_tx_arb: turn out of range");
  a_grant_ready :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_decide && (i_ready != '0) && !i_clear |=> (grant_r != '0))
  else $error("hsd_tx_arb: a ready protocol got no grant");
`endif

endmodule
