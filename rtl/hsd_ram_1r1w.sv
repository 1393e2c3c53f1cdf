// ============================================================================
// hsd_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module hsd_ram_1r1w #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 128,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  // Read data follows one cycle after a read and is held until the next one.
  // A read of the address written in the same cycle returns the old word, so
  // callers must not rely on write-through.
  logic [WIDTH-1:0] mem [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) mem[i_waddr] <= i_wdata;
  end

  always_ff @(posedge i_clk) begin
    if (i_re) rdata_r <= mem[i_raddr];
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  a_waddr_range: assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH))
    else $error("hsd_ram_1r1w: write address out of range");
  a_raddr_range: assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH))
    else $error("hsd_ram_1r1w: read address out of range");
`endif

endmodule
