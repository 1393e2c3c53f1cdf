// ============================================================================
// hsd_axi_tb_if.sv : one AXI4 port of the AXI unit testbench
// ============================================================================

interface hsd_axi_tb_if (
    input logic clk
);

  logic [  7:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic [  3:0] awregion;
  logic [  7:0] awuser;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  7:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  7:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [  3:0] arqos;
  logic [  3:0] arregion;
  logic [  7:0] aruser;
  logic         arvalid;
  logic         arready;
  logic [  7:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

endinterface
