// ============================================================================
// hsd_credit_props.sv : credit conservation and grant checks
// ============================================================================

module hsd_credit_props
  import hsd_pkg::*;
(
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic                                          i_link_clear,
    input logic                                          i_pool_load,
    input pool_vec_t                                     i_partner_pool,
    input logic        [NUM_CLASSES-1:0]                 i_req_valid,
    input logic        [NUM_CLASSES-1:0][CRED_REQ_W-1:0] i_req_slots,
    input logic        [NUM_CLASSES-1:0]                 o_gnt,
    input logic        [NUM_CLASSES-1:0][CRED_RET_W-1:0] i_ret,
    input cred_field_t                                   o_tx_field,
    input logic                                          i_tx_field_taken,
    input logic                                          i_rx_field_valid,
    input cred_field_t                                   i_rx_field,
    input pool_vec_t                                     o_avail
);

  // Cycles from a pool load and from a received field to the available count
  localparam int unsigned POOL_DELAY   = 3;
  localparam int unsigned RETURN_DELAY = 4;

  logic clear;

  assign clear = !i_rst_n || i_link_clear;

  // ==========================================================================
  // Reference counts of each class, all modulo 8192
  // ==========================================================================

  // The partner's count as last received and the pool as last loaded,
  // each delayed to the cycle in which it reaches o_avail
  pool_vec_t pool_line_r   [POOL_DELAY];
  pool_vec_t return_line_r [RETURN_DELAY];
  pool_vec_t granted_r;
  pool_vec_t pool_applied;
  pool_vec_t returned_applied;
  pool_vec_t outstanding;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      for (int s = 0; s < POOL_DELAY; s++) pool_line_r[s] <= '0;
      for (int s = 0; s < RETURN_DELAY; s++) return_line_r[s] <= '0;
      granted_r <= '0;
    end else begin
      pool_line_r[0] <= i_pool_load ? i_partner_pool : pool_line_r[0];
      for (int s = 1; s < POOL_DELAY; s++) pool_line_r[s] <= pool_line_r[s-1];

      return_line_r[0] <= return_line_r[0];
      if (i_rx_field_valid) begin
        if (i_rx_field.pending.cls < 3'(NUM_CLASSES))
          return_line_r[0][i_rx_field.pending.cls] <= i_rx_field.pending.count;
        if (i_rx_field.rotate.cls < 3'(NUM_CLASSES))
          return_line_r[0][i_rx_field.rotate.cls] <= i_rx_field.rotate.count;
      end
      for (int s = 1; s < RETURN_DELAY; s++) return_line_r[s] <= return_line_r[s-1];

      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (o_gnt[c]) granted_r[c] <= granted_r[c] + CRED_CNT_W'(i_req_slots[c]);
      end
    end
  end

  assign pool_applied     = pool_line_r[POOL_DELAY-1];
  assign returned_applied = return_line_r[RETURN_DELAY-1];

  logic [NUM_CLASSES-1:0] conserved;
  logic [NUM_CLASSES-1:0] within_pool;
  logic [NUM_CLASSES-1:0] grant_covered;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      outstanding[c]   = granted_r[c] - returned_applied[c];
      conserved[c]     = (o_avail[c] + outstanding[c]) == pool_applied[c];
      within_pool[c]   = (o_avail[c] <= pool_applied[c]) && (outstanding[c] <= pool_applied[c]);
      grant_covered[c] = !o_gnt[c] || (CRED_CNT_W'(i_req_slots[c]) <= o_avail[c]);
    end
  end

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  // The partner frees any number of the slots it holds in each cycle, and
  // every field entry carries the partner's count at that time. Pools only
  // grow between clears and stay below 4096, so that no count wraps twice.
  localparam int unsigned POOL_MAX = 4095;

  logic      started_r = 1'b0;
  pool_vec_t released_r;
  pool_vec_t held;

  // Left undriven, so that the proof script makes it a free input
  (* anyseq *) pool_vec_t release_step;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) held[c] = granted_r[c] - released_r[c];
  end

  always_ff @(posedge i_clk) begin
    if (clear) released_r <= '0;
    else begin
      for (int c = 0; c < NUM_CLASSES; c++) released_r[c] <= released_r[c] + release_step[c];
    end
  end

  always @(*) begin
    if (!started_r) assume (!i_rst_n);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      assume (release_step[c] <= held[c]);
      assume (!i_req_valid[c] || i_req_slots[c] != '0);
      if (i_pool_load) begin
        assume (i_partner_pool[c] >= pool_line_r[0][c]);
        assume (i_partner_pool[c] <= CRED_CNT_W'(POOL_MAX));
      end
    end
    if (i_rx_field_valid) begin
      if (i_rx_field.pending.cls < 3'(NUM_CLASSES))
        assume (i_rx_field.pending.count == released_r[i_rx_field.pending.cls]);
      if (i_rx_field.rotate.cls < 3'(NUM_CLASSES))
        assume (i_rx_field.rotate.count == released_r[i_rx_field.rotate.cls]);
    end
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================

  // Every class runs the same logic, so the proof takes one class at a time
  // to keep the state small.
`ifndef PROVE_CLASS
  `define PROVE_CLASS 0
`endif

  always @(posedge i_clk) begin
    if (started_r && i_rst_n && !i_link_clear) begin
      p_conserved : assert (conserved[`PROVE_CLASS]);
      p_within_pool : assert (within_pool[`PROVE_CLASS]);
      p_grant_covered : assert (grant_covered[`PROVE_CLASS]);
    end
  end
`else
  // ==========================================================================
  // Properties for simulation
  // ==========================================================================

  a_conserved :
  assert property (@(posedge i_clk) disable iff (clear) &conserved)
  else $error("hsd_credit_props: available plus outstanding differs from the pool");
  a_within_pool :
  assert property (@(posedge i_clk) disable iff (clear) &within_pool)
  else $error("hsd_credit_props: available or outstanding count above the pool");
  a_grant_covered :
  assert property (@(posedge i_clk) disable iff (clear) |o_gnt |-> &grant_covered)
  else $error("hsd_credit_props: grant above the available count");
`endif

endmodule

bind hsd_credit hsd_credit_props u_props (.*);
