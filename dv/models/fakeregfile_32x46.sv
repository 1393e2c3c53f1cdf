// ============================================================================
// fakeregfile_32x46.sv : simulation model of the 1R1W register file macro
// ============================================================================

module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem[32];

  // An unknown control leaves every word or the read data unknown, as the
  // silicon would, and it is an error from edge +ram_check_edge on (the first
  // edge by default). A gate-level run from unknown state sets a later edge,
  // because the controls stay unknown until the reset reaches the registers
  // that drive them.
  int unsigned check_edge = 1;
  int unsigned write_edges = 0;
  int unsigned read_edges = 0;

  initial void'($value$plusargs("ram_check_edge=%d", check_edge));

  // Write, one mask bit per data bit
  always @(posedge wclk) begin
    write_edges++;
    if ($isunknown(wen_in) || (wen_in === 1'b1 && $isunknown({waddr_in, wmask_in}))) begin
      if (write_edges >= check_edge)
        $error("fakeregfile_32x46: unknown write enable, address or mask");
      foreach (mem[i]) mem[i] <= 'x;
    end else begin
      if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read of the row written on the same edge returns the old word
  always @(posedge rclk) begin
    read_edges++;
    if ($isunknown(ren_in) || (ren_in === 1'b1 && $isunknown(raddr_in))) begin
      if (read_edges >= check_edge) $error("fakeregfile_32x46: unknown read enable or address");
      rdata_out <= 'x;
    end else begin
      if (ren_in) rdata_out <= mem[raddr_in];
    end
  end

endmodule
