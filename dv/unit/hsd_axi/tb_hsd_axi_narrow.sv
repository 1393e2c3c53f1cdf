// ============================================================================
// tb_hsd_axi_narrow.sv : AXI unit testbench with narrow IDs and user bits
// ============================================================================

module tb_hsd_axi_narrow;

  tb_hsd_axi #(
      .ID_W  (4),
      .USER_W(4)
  ) u_tb ();

endmodule
