// ============================================================================
// hsd_tb_top_pkg.sv : classes of the top-level testbench
// ============================================================================

package hsd_tb_top_pkg;

  `include "hsd_tb_util.svh"
  `include "hsd_tb_axi.svh"
  `include "hsd_tb_msg.svh"
  `include "hsd_tb_stream.svh"
  `include "hsd_tb_apb.svh"
  `include "hsd_tb_env.svh"

endpackage
