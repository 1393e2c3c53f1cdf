// ============================================================================
// hsd_clk_gate.sv : clock gate wrapper
// ============================================================================

module hsd_clk_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_clk
);

`ifdef HSD_CLOCK_GATE_CELL

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (i_test_enable),
      .GCLK(o_clk)
  );

`else

  logic enable_latch;

  // Enable latch, transparent while the clock is low
  always_latch begin
    if (!i_clk) enable_latch = i_enable | i_test_enable;
  end

  assign o_clk = i_clk & enable_latch;

`endif

endmodule
