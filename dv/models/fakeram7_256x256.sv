// ============================================================================
// fakeram7_256x256.sv : simulation model of the one-port SRAM macro
// ============================================================================

module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [7:0]   addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  logic [255:0] mem [256];

  // Read data is held through a write and through idle cycles
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

  // Unknown controls
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in === 1'b1 && $isunknown({we_in, addr_in})))
      $error("fakeram7_256x256: unknown enable or address");
  end

endmodule
