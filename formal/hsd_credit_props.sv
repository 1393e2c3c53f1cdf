// ============================================================================
// hsd_credit_props.sv : credit conservation and grant checks
// ============================================================================

module hsd_credit_props
  import hsd_pkg::*;
#(
    parameter  int unsigned CNT_W   = CRED_CNT_W,
    localparam int unsigned ENTRY_W = 3 + CNT_W
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic                                   i_link_clear,
    input logic                                   i_pool_load,
    input logic [NUM_CLASSES-1:0][     CNT_W-1:0] i_partner_pool,
    input logic [NUM_CLASSES-1:0]                 i_req_valid,
    input logic [NUM_CLASSES-1:0][CRED_REQ_W-1:0] i_req_slots,
    input logic [NUM_CLASSES-1:0]                 o_gnt,
    input logic [NUM_CLASSES-1:0][CRED_RET_W-1:0] i_ret,
    input logic [            1:0][   ENTRY_W-1:0] o_tx_field,
    input logic                                   i_tx_field_taken,
    input logic                                   i_rx_field_valid,
    input logic [            1:0][   ENTRY_W-1:0] i_rx_field,
    input logic [NUM_CLASSES-1:0][     CNT_W-1:0] o_avail,
    input logic [NUM_CLASSES-1:0][     CNT_W-1:0] pool_r,
    input logic                                   load_r,
    input logic [NUM_CLASSES-1:0][     CNT_W-1:0] load_delta_r,
    input logic [NUM_CLASSES-1:0][     CNT_W-1:0] add_r,
    input logic [NUM_CLASSES-1:0][     CNT_W-1:0] seen_r,
    input logic                                   rxf_valid_r,
    input logic [            1:0][   ENTRY_W-1:0] rxf_r,
    input logic [            2:0]                 d_pend_cls_r,
    input logic [            2:0]                 d_rot_cls_r,
    input logic [      CNT_W-1:0]                 d_pend_diff_r,
    input logic [      CNT_W-1:0]                 d_rot_diff_r
);

  typedef logic [CNT_W-1:0] cnt_t;
  typedef cnt_t [NUM_CLASSES-1:0] cnt_vec_t;

  typedef struct packed {
    logic [2:0] cls;
    cnt_t       count;
  } entry_t;

  typedef struct packed {
    entry_t rotate;
    entry_t pending;
  } field_t;

  field_t rx_field;

  assign rx_field = i_rx_field;

  // Cycles from a pool load and from a received field to the available count
  localparam int unsigned POOL_DELAY = 3;
  localparam int unsigned RETURN_DELAY = 4;

  logic clear;

  assign clear = !i_rst_n || i_link_clear;

  // ==========================================================================
  // Reference counts of each class, modulo 2 ** CNT_W
  // ==========================================================================

  // The partner's count as last received and the pool as last loaded,
  // each delayed to the cycle in which it reaches o_avail
  cnt_vec_t pool_line_r   [POOL_DELAY];
  cnt_vec_t return_line_r [RETURN_DELAY];
  cnt_vec_t granted_r;
  cnt_vec_t pool_applied;
  cnt_vec_t returned_applied;
  cnt_vec_t outstanding;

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
        if (rx_field.pending.cls < 3'(NUM_CLASSES))
          return_line_r[0][rx_field.pending.cls] <= rx_field.pending.count;
        if (rx_field.rotate.cls < 3'(NUM_CLASSES))
          return_line_r[0][rx_field.rotate.cls] <= rx_field.rotate.count;
      end
      for (int s = 1; s < RETURN_DELAY; s++) return_line_r[s] <= return_line_r[s-1];

      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (o_gnt[c]) granted_r[c] <= granted_r[c] + CNT_W'(i_req_slots[c]);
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
      grant_covered[c] = !o_gnt[c] || (CNT_W'(i_req_slots[c]) <= o_avail[c]);
    end
  end

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  // The partner frees any number of the slots it holds in each cycle, and
  // every field entry carries the partner's count at that time. Pools only
  // grow between clears and stay below half the count range, so that no
  // count wraps twice. Requests stay below the same limit, which matters
  // only at reduced widths.
  localparam int unsigned POOL_MAX = 2 ** (CNT_W - 1) - 1;

  logic     started_r = 1'b0;
  cnt_vec_t released_r;
  cnt_vec_t held;

  // Left undriven, so that the proof script makes it a free input
  (* anyseq *)cnt_vec_t release_step;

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
      assume (!i_req_valid[c] || i_req_slots[c] <= CRED_REQ_W'(POOL_MAX));
      if (i_pool_load) begin
        assume (i_partner_pool[c] >= pool_line_r[0][c]);
        assume (i_partner_pool[c] <= CNT_W'(POOL_MAX));
      end
    end
    if (i_rx_field_valid) begin
      if (rx_field.pending.cls < 3'(NUM_CLASSES))
        assume (rx_field.pending.count == released_r[rx_field.pending.cls]);
      if (rx_field.rotate.cls < 3'(NUM_CLASSES))
        assume (rx_field.rotate.count == released_r[rx_field.rotate.cls]);
    end
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================

  // A task may check one class only, because every class runs the same
  // logic and a single class keeps the proof small
`ifdef PROVE_CLASS
  localparam logic [NUM_CLASSES-1:0] CHECKED = NUM_CLASSES'(1) << `PROVE_CLASS;
`else
  localparam logic [NUM_CLASSES-1:0] CHECKED = '1;
`endif

  always @(posedge i_clk) begin
    if (started_r && i_rst_n && !i_link_clear) begin
      p_conserved : assert (&(conserved | ~CHECKED));
      p_within_pool : assert (&(within_pool | ~CHECKED));
      p_grant_covered : assert (&(grant_covered | ~CHECKED));
    end
  end

  // Invariants of the unit's pipeline and of the order of the reference
  // counts, which let the induction close. They are checked like the
  // properties.
  field_t                   rxf;
  logic   [NUM_CLASSES-1:0] pipe_ok;
  logic   [NUM_CLASSES-1:0] order_ok;

  assign rxf = rxf_r;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cnt_t pool_0;
      cnt_t pool_1;
      cnt_t pool_2;
      cnt_t diff_sum;
      cnt_t staged;

      pool_0 = pool_line_r[0][c];
      pool_1 = pool_line_r[1][c];
      pool_2 = pool_line_r[2][c];
      diff_sum = (d_pend_cls_r == 3'(c) ? d_pend_diff_r : '0) +
                 (d_rot_cls_r == 3'(c) ? d_rot_diff_r : '0);
      staged = return_line_r[1][c];
      if (rxf_valid_r && rxf.pending.cls == 3'(c)) staged = rxf.pending.count;
      if (rxf_valid_r && rxf.rotate.cls == 3'(c)) staged = rxf.rotate.count;

      pipe_ok[c] = (pool_r[c] == pool_0) &&
                   (load_r ? (load_delta_r[c] == pool_0 - pool_1) : (pool_0 == pool_1)) &&
                   (add_r[c] == (pool_1 - pool_2) + (return_line_r[2][c] - return_line_r[3][c])) &&
                   (diff_sum == return_line_r[1][c] - return_line_r[2][c]) &&
                   (seen_r[c] == return_line_r[1][c]) &&
                   (return_line_r[0][c] == staged);

      order_ok[c] = (pool_1 <= pool_0) && (pool_2 <= pool_1) && (pool_0 <= CNT_W'(POOL_MAX)) &&
                    (held[c] <= granted_r[c] - return_line_r[0][c]) &&
                    (granted_r[c] - return_line_r[0][c] <= granted_r[c] - return_line_r[1][c]) &&
                    (granted_r[c] - return_line_r[1][c] <= granted_r[c] - return_line_r[2][c]) &&
                    (granted_r[c] - return_line_r[2][c] <= granted_r[c] - return_line_r[3][c]);
    end
  end

  always @(posedge i_clk) begin
    if (started_r && i_rst_n && !i_link_clear) begin
      h_pipeline : assert (&(pipe_ok | ~CHECKED));
      h_order : assert (&(order_ok | ~CHECKED));
    end
  end

  // Wrap of the granted count
  logic [NUM_CLASSES-1:0] wrapped_r;

  always_ff @(posedge i_clk) begin
    if (clear) wrapped_r <= '0;
    else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (o_gnt[c] && (granted_r[c] + CNT_W'(i_req_slots[c]) < granted_r[c]))
          wrapped_r[c] <= 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    if (started_r && i_rst_n && !i_link_clear) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (CHECKED[c]) cover (wrapped_r[c]);
      end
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

bind hsd_credit hsd_credit_props #(.CNT_W(CNT_W)) u_props (.*);
