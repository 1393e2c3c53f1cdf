// ============================================================================
// hsd_tb_top_ifs.sv : port bundles of one die for the top testbench
// ============================================================================

// ----------------------------------------------------------------------------
// Die clock, reset and status
// ----------------------------------------------------------------------------
interface hsd_tb_die_if (
    input logic i_clk
);
  logic   rst_n;
  logic   link_up;
  logic   irq;
  longint cycle;
endinterface

// ----------------------------------------------------------------------------
// AXI4, seen from neither side
// ----------------------------------------------------------------------------
interface hsd_tb_axi_if #(
    parameter int unsigned ID_W   = 8,
    parameter int unsigned ADDR_W = 64
) (
    input logic i_clk
);
  logic [  ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [       7:0] awlen;
  logic [       2:0] awsize;
  logic [       1:0] awburst;
  logic              awlock;
  logic [       3:0] awcache;
  logic [       2:0] awprot;
  logic [       3:0] awqos;
  logic [       3:0] awregion;
  logic              awvalid;
  logic              awready;

  logic [     511:0] wdata;
  logic [      63:0] wstrb;
  logic              wlast;
  logic              wvalid;
  logic              wready;

  logic [  ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic              bvalid;
  logic              bready;

  logic [  ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [       7:0] arlen;
  logic [       2:0] arsize;
  logic [       1:0] arburst;
  logic              arlock;
  logic [       3:0] arcache;
  logic [       2:0] arprot;
  logic [       3:0] arqos;
  logic [       3:0] arregion;
  logic              arvalid;
  logic              arready;

  logic [  ID_W-1:0] rid;
  logic [     511:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
  logic              rvalid;
  logic              rready;
endinterface

// ----------------------------------------------------------------------------
// Message interface
// ----------------------------------------------------------------------------
interface hsd_tb_msg_if (
    input logic i_clk
);
  logic         tx_valid;
  logic [  1:0] tx_class;
  logic [511:0] tx_data;
  logic [  3:0] tx_credit;
  logic         rx_valid;
  logic [  1:0] rx_class;
  logic [511:0] rx_data;
  logic [  3:0] rx_credit;
endinterface

// ----------------------------------------------------------------------------
// AXI4-Stream, both directions
// ----------------------------------------------------------------------------
interface hsd_tb_st_if (
    input logic i_clk
);
  logic         tx_tvalid;
  logic         tx_tready;
  logic [511:0] tx_tdata;
  logic [ 63:0] tx_tkeep;
  logic         tx_tlast;
  logic         rx_tvalid;
  logic         rx_tready;
  logic [511:0] rx_tdata;
  logic [ 63:0] rx_tkeep;
  logic         rx_tlast;
endinterface

// ----------------------------------------------------------------------------
// APB4
// ----------------------------------------------------------------------------
interface hsd_tb_apb_if (
    input logic i_clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
