// ============================================================================
// hsd_fifo.sv : small flop FIFO
// ============================================================================

module hsd_fifo #(
    parameter  int unsigned DEPTH = 4,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r    [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic             push;
  logic             pop;

  assign push = i_push && !o_full;
  assign pop  = i_pop && !o_empty;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) wr_ptr_r <= ptr_inc(wr_ptr_r);
      if (pop) rd_ptr_r <= ptr_inc(rd_ptr_r);
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) mem_r[wr_ptr_r] <= i_data;
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (int'(count_r) == DEPTH);
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_push |-> !o_full || i_clear)
  else $error("hsd_fifo: push while full");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_pop |-> !o_empty || i_clear)
  else $error("hsd_fifo: pop while empty");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(count_r) <= DEPTH)
  else $error("hsd_fifo: count out of range");
`endif

endmodule
