// ============================================================================
// fakeregfile_128x64.sv : simulation model of the 1R1W register file macro
// ============================================================================

module fakeregfile_128x64 (
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [6:0]  waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in,
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [6:0]  raddr_in,
  output logic [63:0] rdata_out
);

  logic [63:0] mem [128];

  // Write, one mask bit per data bit
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read of the row written on the same edge returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

  // Unknown controls
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in === 1'b1 && $isunknown({waddr_in, wmask_in})))
      $error("fakeregfile_128x64: unknown write enable, address or mask");
  end

  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in === 1'b1 && $isunknown(raddr_in)))
      $error("fakeregfile_128x64: unknown read enable or address");
  end

endmodule
