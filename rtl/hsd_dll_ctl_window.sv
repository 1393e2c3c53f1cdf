// ============================================================================
// hsd_dll_ctl_window.sv : pass window search during a code scan
// ============================================================================

module hsd_dll_ctl_window
  import hsd_pkg::*;
#(
    localparam int unsigned SUM_W = CODE_W + 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_step,
    input  code_t             i_code,
    input  logic              i_pass,
    input  logic              i_inner_pass,
    input  logic              i_last,
    input  code_t             i_bound_lo,
    input  code_t             i_bound_hi,
    input  logic  [SUM_W-1:0] i_target_sum,
    input  code_t             i_min_width,
    input  code_t             i_guard,
    output logic              o_found,
    output code_t             o_lo,
    output code_t             o_hi
);

  // --------------------------------------------------------------------------
  // Current run
  // --------------------------------------------------------------------------
  // A run is a stretch of codes with i_pass set. Within it the first and last
  // codes with i_inner_pass also set form the inner window, which gives the
  // width and the centre, while the run itself decides how close the window
  // is to the bounds.
  logic  run_active_r;
  code_t run_lo_r;
  logic  inner_seen_r;
  code_t inner_lo_r;
  code_t inner_hi_r;
  logic  inner_now;
  logic  close_nxt;
  code_t close_lo_nxt;
  code_t close_hi_nxt;
  logic  close_inner_nxt;
  code_t close_inner_lo_nxt;
  code_t close_inner_hi_nxt;

  assign inner_now = i_pass && i_inner_pass;

  always_comb begin
    close_nxt          = 1'b0;
    close_lo_nxt       = run_active_r ? run_lo_r : i_code;
    close_hi_nxt       = i_code;
    close_inner_nxt    = (run_active_r && inner_seen_r) || inner_now;
    close_inner_lo_nxt = (run_active_r && inner_seen_r) ? inner_lo_r : i_code;
    close_inner_hi_nxt = inner_now ? i_code : inner_hi_r;
    if (i_step) begin
      if (i_pass) begin
        close_nxt = i_last;
      end else if (run_active_r) begin
        close_nxt    = 1'b1;
        close_hi_nxt = i_code - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      run_active_r <= 1'b0;
      run_lo_r     <= '0;
      inner_seen_r <= 1'b0;
      inner_lo_r   <= '0;
      inner_hi_r   <= '0;
    end else if (i_step) begin
      if (i_pass && !run_active_r) run_lo_r <= i_code;
      run_active_r <= i_pass && !i_last;
      if (i_pass) begin
        inner_seen_r <= close_inner_nxt;
        inner_lo_r   <= close_inner_lo_nxt;
        inner_hi_r   <= close_inner_hi_nxt;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Candidate check
  // --------------------------------------------------------------------------
  logic              cand_valid_r;
  code_t             cand_lo_r;
  code_t             cand_hi_r;
  logic              cand_inner_r;
  code_t             cand_inner_lo_r;
  code_t             cand_inner_hi_r;
  logic              eval_valid_r;
  logic              eval_clear_r;
  code_t             eval_lo_r;
  code_t             eval_hi_r;
  logic  [SUM_W-1:0] eval_sum_r;
  logic              cand_wide;
  logic              cand_inside;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= close_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_nxt) begin
      cand_lo_r       <= close_lo_nxt;
      cand_hi_r       <= close_hi_nxt;
      cand_inner_r    <= i_pass ? close_inner_nxt : inner_seen_r;
      cand_inner_lo_r <= i_pass ? close_inner_lo_nxt : inner_lo_r;
      cand_inner_hi_r <= i_pass ? close_inner_hi_nxt : inner_hi_r;
    end
  end

  assign cand_wide   = SUM_W'(cand_inner_hi_r - cand_inner_lo_r) + 1'b1 >= SUM_W'(i_min_width);
  assign cand_inside = (cand_lo_r != i_bound_lo) && (cand_hi_r != i_bound_hi);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      eval_valid_r <= 1'b0;
    end else begin
      eval_valid_r <= cand_valid_r && cand_inner_r && cand_wide && cand_inside;
    end
  end

  always_ff @(posedge i_clk) begin
    eval_lo_r <= cand_inner_lo_r;
    eval_hi_r <= cand_inner_hi_r;
    eval_sum_r <= SUM_W'(cand_inner_lo_r) + SUM_W'(cand_inner_hi_r);
    eval_clear_r <= (SUM_W'(cand_lo_r) > SUM_W'(i_bound_lo) + SUM_W'(i_guard)) &&
        (SUM_W'(cand_hi_r) + SUM_W'(i_guard) < SUM_W'(i_bound_hi));
  end

  // --------------------------------------------------------------------------
  // Best window
  // --------------------------------------------------------------------------
  // A window clear of both bounds by more than i_guard codes beats one that
  // is not, then the centre nearest the target wins. Distances are kept as
  // twice the centre offset to avoid halving, and the first window wins a
  // tie.
  logic              found_r;
  logic              best_clear_r;
  logic              better;
  code_t             best_lo_r;
  code_t             best_hi_r;
  logic  [SUM_W-1:0] best_distance_r;
  logic  [SUM_W-1:0] distance;

  assign distance = (eval_sum_r >= i_target_sum) ? eval_sum_r - i_target_sum :
      i_target_sum - eval_sum_r;
  assign better   = !found_r || (eval_clear_r && !best_clear_r) ||
      ((eval_clear_r == best_clear_r) && (distance < best_distance_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      found_r         <= 1'b0;
      best_clear_r    <= 1'b0;
      best_lo_r       <= '0;
      best_hi_r       <= '0;
      best_distance_r <= '1;
    end else if (eval_valid_r && better) begin
      found_r         <= 1'b1;
      best_clear_r    <= eval_clear_r;
      best_lo_r       <= eval_lo_r;
      best_hi_r       <= eval_hi_r;
      best_distance_r <= distance;
    end
  end

  assign o_found = found_r;
  assign o_lo    = best_lo_r;
  assign o_hi    = best_hi_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_run_order: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_clear)
    cand_valid_r |-> cand_lo_r <= cand_hi_r)
    else $error("hsd_dll_ctl_window: window %0d..%0d reversed", cand_lo_r, cand_hi_r);
  a_inner_inside: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_clear)
    cand_valid_r && cand_inner_r |->
      cand_lo_r <= cand_inner_lo_r && cand_inner_lo_r <= cand_inner_hi_r &&
      cand_inner_hi_r <= cand_hi_r)
    else $error("hsd_dll_ctl_window: inner window outside its run");
  a_best_order: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_found |-> o_lo <= o_hi)
    else $error("hsd_dll_ctl_window: best window reversed");
  // verilog_format: on
`endif

endmodule
