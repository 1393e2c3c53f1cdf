// ============================================================================
// tb_hsd_replay_bonded.sv : replay unit testbench at two modules
// ============================================================================

module tb_hsd_replay_bonded;

  tb_hsd_replay #(.NUM_MODULES(2)) u_bench ();

endmodule
