// ============================================================================
// hsd_axi_mwq.sv : queue taking up to four entries per cycle
// ============================================================================

module hsd_axi_mwq #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 117,
    localparam int unsigned LANES = 4,
    localparam int unsigned ROWS  = DEPTH / LANES,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic [      2:0]            i_push_count,
    input  logic [LANES-1:0][WIDTH-1:0] i_push_data,
    output logic [CNT_W-1:0]            o_count,
    input  logic                        i_pop,
    output logic                        o_valid,
    output logic [WIDTH-1:0]            o_data
);

  // Entry e sits in bank e mod 4 at row e / 4, so the up to four entries of
  // one push always fall into different banks.
  localparam int unsigned BUF_DEPTH = 2;

  logic [PTR_W-1:0]            wr_ptr_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [CNT_W-1:0]            ram_count_r;
  logic [CNT_W-1:0]            count_r;
  logic                        inflight_r;
  logic [      1:0]            inflight_bank_r;
  logic [      1:0]            buf_count_r;
  logic                        buf_head_r;
  logic [WIDTH-1:0]            buf_data_r      [BUF_DEPTH];
  logic [LANES-1:0]            bank_we;
  logic [LANES-1:0][ROW_W-1:0] bank_waddr;
  logic [LANES-1:0][WIDTH-1:0] bank_wdata;
  logic [LANES-1:0][WIDTH-1:0] bank_rdata;
  logic                        pop;
  logic                        rd_issue;
  logic                        issue_free;
  logic                        issue_full;
  logic [CNT_W-1:0]            ram_count_in;
  logic [CNT_W-1:0]            count_in;
  logic                        buf_tail;

  assign pop          = i_pop && (buf_count_r != 2'd0);

  // Read issue and counts
  // The pop arrives late, so it only selects between results prepared from
  // registers.
  assign issue_free   = (ram_count_r != '0) && (({1'b0, buf_count_r} + 3'(inflight_r)) <= 3'd1);
  assign issue_full   = (ram_count_r != '0) && !issue_free;
  assign rd_issue     = issue_free || (issue_full && pop);
  assign ram_count_in = ram_count_r + CNT_W'(i_push_count);
  assign count_in     = count_r + CNT_W'(i_push_count);

  assign buf_tail     = buf_head_r ^ buf_count_r[0];

  // Lane to bank rotation
  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      logic [1:0] lane;
      lane          = 2'(b) - wr_ptr_r[1:0];
      bank_we[b]    = ({1'b0, lane} < i_push_count);
      bank_waddr[b] = wr_ptr_r[PTR_W-1:2] + ROW_W'(2'(b) < wr_ptr_r[1:0]);
      bank_wdata[b] = i_push_data[lane];
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_bank
    hsd_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (bank_we[b]),
        .i_waddr(bank_waddr[b]),
        .i_wdata(bank_wdata[b]),
        .i_re   (rd_issue && (rd_ptr_r[1:0] == 2'(b))),
        .i_raddr(rd_ptr_r[PTR_W-1:2]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r        <= '0;
      rd_ptr_r        <= '0;
      ram_count_r     <= '0;
      count_r         <= '0;
      inflight_r      <= 1'b0;
      inflight_bank_r <= '0;
      buf_count_r     <= '0;
      buf_head_r      <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(i_push_count);
      if (rd_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
      ram_count_r     <= rd_issue ? ram_count_in - 1'b1 : ram_count_in;
      count_r         <= pop ? count_in - 1'b1 : count_in;
      inflight_r      <= rd_issue;
      inflight_bank_r <= rd_ptr_r[1:0];
      buf_count_r     <= buf_count_r + 2'(inflight_r) - 2'(pop);
      if (pop) buf_head_r <= !buf_head_r;
    end
  end

  // Head buffer
  always_ff @(posedge i_clk) begin
    if (inflight_r) buf_data_r[buf_tail] <= bank_rdata[inflight_bank_r];
  end

  assign o_count = count_r;
  assign o_valid = (buf_count_r != 2'd0);
  assign o_data  = buf_data_r[buf_head_r];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if ((DEPTH % LANES) != 0 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("hsd_axi_mwq: DEPTH must be a power of two of at least 4");
  end

`ifndef SYNTHESIS
  a_push_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_push_count <= 3'(LANES))
  else $error("hsd_axi_mwq: push count out of range");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_clear)
    (int'(count_r) + int'(i_push_count) - int'(pop)) <= DEPTH)
  else $error("hsd_axi_mwq: overflow");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_pop && !i_clear |-> o_valid)
  else $error("hsd_axi_mwq: pop while empty");
`endif

endmodule
