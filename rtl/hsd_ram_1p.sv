// ============================================================================
// hsd_ram_1p.sv : single-port RAM wrapper
// ============================================================================

module hsd_ram_1p #(
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned WIDTH  = 512,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // Read data follows one cycle after a read and is held until the next one.
  // A write leaves the read data unchanged, as the macros do.
  logic [WIDTH-1:0] mem [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem[i_addr] <= i_wdata;
      else rdata_r <= mem[i_addr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  a_addr_range: assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
    else $error("hsd_ram_1p: address out of range");
`endif

endmodule
