// ============================================================================
// tb_hsd_csr_bonded.sv : register file testbench, bonded build
// ============================================================================

module tb_hsd_csr_bonded;

  tb_hsd_csr #(.NUM_MODULES(2)) u_bench ();

endmodule
