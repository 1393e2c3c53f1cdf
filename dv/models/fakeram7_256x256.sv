// ============================================================================
// fakeram7_256x256.sv : simulation model of the one-port SRAM macro
// ============================================================================

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic        [255:0] mem            [256];

  // Read data is held through a write and through idle cycles. An unknown
  // control leaves every word and the read data unknown, as the silicon
  // would, and it is an error from edge +ram_check_edge on (the first edge
  // by default). A gate-level run from unknown state sets a later edge,
  // because the controls stay unknown until the reset reaches the registers
  // that drive them.
  int unsigned         check_edge = 1;
  int unsigned         edges = 0;

  initial void'($value$plusargs("ram_check_edge=%d", check_edge));

  always @(posedge clk) begin
    edges++;
    if ($isunknown(ce_in) || (ce_in === 1'b1 && $isunknown({we_in, addr_in}))) begin
      if (edges >= check_edge) $error("fakeram7_256x256: unknown enable or address");
      foreach (mem[i]) mem[i] <= 'x;
      rd_out <= 'x;
    end else begin
      if (ce_in) begin
        if (we_in) mem[addr_in] <= wd_in;
        else rd_out <= mem[addr_in];
      end
    end
  end

endmodule
