// ============================================================================
// hsd_axi_ramq.sv : RAM-backed FIFO with a registered head
// ============================================================================

module hsd_axi_ramq #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned DATA_W = 512,
    parameter  int unsigned SIDE_W = 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_push,
    input  logic [DATA_W-1:0] i_push_data,
    input  logic [SIDE_W-1:0] i_push_side,
    output logic [ CNT_W-1:0] o_count,
    input  logic              i_pop,
    output logic              o_valid,
    output logic [DATA_W-1:0] o_data,
    output logic [SIDE_W-1:0] o_side
);

  // The RAM has one cycle of read latency, so the head is kept in a two-entry
  // buffer that a read refills while the previous head is taken. The count
  // covers the RAM, the read in flight and the buffer, and never exceeds
  // DEPTH.
  localparam int unsigned BUF_DEPTH = 2;

  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [ CNT_W-1:0] ram_count_r;
  logic [ CNT_W-1:0] count_r;
  logic              inflight_r;
  logic [       1:0] buf_count_r;
  logic              buf_head_r;
  logic [DATA_W-1:0] buf_data_r   [BUF_DEPTH];
  logic [SIDE_W-1:0] buf_side_r   [BUF_DEPTH];
  logic [DATA_W-1:0] ram_data;
  logic [SIDE_W-1:0] ram_side;
  logic              pop;
  logic              rd_issue;
  logic              issue_free;
  logic              issue_full;
  logic [ CNT_W-1:0] ram_count_in;
  logic [ CNT_W-1:0] count_in;
  logic              buf_tail;

  function automatic logic [ADDR_W-1:0] ptr_inc(input logic [ADDR_W-1:0] ptr);
    return (int'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  assign pop          = i_pop && (buf_count_r != 2'd0);

  // Read issue and counts
  // The pop arrives late, so it only selects between results prepared from
  // registers.
  assign issue_free   = (ram_count_r != '0) && (({1'b0, buf_count_r} + 3'(inflight_r)) <= 3'd1);
  assign issue_full   = (ram_count_r != '0) && !issue_free;
  assign rd_issue     = issue_free || (issue_full && pop);
  assign ram_count_in = ram_count_r + CNT_W'(i_push);
  assign count_in     = count_r + CNT_W'(i_push);

  assign buf_tail     = buf_head_r ^ buf_count_r[0];

  // Storage
  hsd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_push_data),
      .i_re   (rd_issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_data)
  );

  hsd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(SIDE_W)
  ) u_side_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_push_side),
      .i_re   (rd_issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_side)
  );

  // Pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      ram_count_r <= '0;
      count_r     <= '0;
      inflight_r  <= 1'b0;
      buf_count_r <= '0;
      buf_head_r  <= 1'b0;
    end else begin
      if (i_push) wr_ptr_r <= ptr_inc(wr_ptr_r);
      if (rd_issue) rd_ptr_r <= ptr_inc(rd_ptr_r);
      ram_count_r <= rd_issue ? ram_count_in - 1'b1 : ram_count_in;
      count_r     <= pop ? count_in - 1'b1 : count_in;
      inflight_r  <= rd_issue;
      buf_count_r <= buf_count_r + 2'(inflight_r) - 2'(pop);
      if (pop) buf_head_r <= !buf_head_r;
    end
  end

  // Head buffer
  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      buf_data_r[buf_tail] <= ram_data;
      buf_side_r[buf_tail] <= ram_side;
    end
  end

  assign o_count = count_r;
  assign o_valid = (buf_count_r != 2'd0);
  assign o_data  = buf_data_r[buf_head_r];
  assign o_side  = buf_side_r[buf_head_r];

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_push && !i_clear |-> (int'(count_r) < DEPTH) || pop)
  else $error("hsd_axi_ramq: push while full");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_pop && !i_clear |-> o_valid)
  else $error("hsd_axi_ramq: pop while empty");
  a_buf_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    ({1'b0, buf_count_r} + 3'(inflight_r)) <= 3'(BUF_DEPTH))
  else $error("hsd_axi_ramq: head buffer overrun");
  a_count_sum :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    int'(count_r) == int'(ram_count_r) + int'(inflight_r) + int'(buf_count_r))
  else $error("hsd_axi_ramq: counts disagree");
`endif

endmodule
