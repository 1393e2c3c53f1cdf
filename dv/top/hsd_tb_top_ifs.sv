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

  // Testbench drives. The classes write the _nxt copies and then count
  // drive_count up, and the copies are applied here as nonblocking
  // assignments. Verilator runs every nonblocking assignment made through a
  // virtual interface as a process of its own, which is slow at about a
  // hundred assignments a cycle.
  logic   rst_n_nxt;
  longint cycle_nxt;
  int     drive_count;

  always @(drive_count) begin
    rst_n <= rst_n_nxt;
    cycle <= cycle_nxt;
  end
endinterface

// ----------------------------------------------------------------------------
// AXI4, seen from neither side
// ----------------------------------------------------------------------------
interface hsd_tb_axi_if #(
    parameter int unsigned ID_W       = 8,
    parameter int unsigned ADDR_W     = 64,
    parameter bit          TB_MANAGER = 1'b1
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

  // Testbench drives
  logic [  ID_W-1:0] awid_nxt;
  logic [ADDR_W-1:0] awaddr_nxt;
  logic [       7:0] awlen_nxt;
  logic [       2:0] awsize_nxt;
  logic [       1:0] awburst_nxt;
  logic              awlock_nxt;
  logic [       3:0] awcache_nxt;
  logic [       2:0] awprot_nxt;
  logic [       3:0] awqos_nxt;
  logic [       3:0] awregion_nxt;
  logic              awvalid_nxt;
  logic              awready_nxt;
  logic [     511:0] wdata_nxt;
  logic [      63:0] wstrb_nxt;
  logic              wlast_nxt;
  logic              wvalid_nxt;
  logic              wready_nxt;
  logic [  ID_W-1:0] bid_nxt;
  logic [       1:0] bresp_nxt;
  logic              bvalid_nxt;
  logic              bready_nxt;
  logic [  ID_W-1:0] arid_nxt;
  logic [ADDR_W-1:0] araddr_nxt;
  logic [       7:0] arlen_nxt;
  logic [       2:0] arsize_nxt;
  logic [       1:0] arburst_nxt;
  logic              arlock_nxt;
  logic [       3:0] arcache_nxt;
  logic [       2:0] arprot_nxt;
  logic [       3:0] arqos_nxt;
  logic [       3:0] arregion_nxt;
  logic              arvalid_nxt;
  logic              arready_nxt;
  logic [  ID_W-1:0] rid_nxt;
  logic [     511:0] rdata_nxt;
  logic [       1:0] rresp_nxt;
  logic              rlast_nxt;
  logic              rvalid_nxt;
  logic              rready_nxt;
  int                drive_count;

  // Only the testbench side is assigned here, because the die drives the
  // other side through its ports
  if (TB_MANAGER) begin : g_manager
    always @(drive_count) begin
      awid     <= awid_nxt;
      awaddr   <= awaddr_nxt;
      awlen    <= awlen_nxt;
      awsize   <= awsize_nxt;
      awburst  <= awburst_nxt;
      awlock   <= awlock_nxt;
      awcache  <= awcache_nxt;
      awprot   <= awprot_nxt;
      awqos    <= awqos_nxt;
      awregion <= awregion_nxt;
      awvalid  <= awvalid_nxt;
      wdata    <= wdata_nxt;
      wstrb    <= wstrb_nxt;
      wlast    <= wlast_nxt;
      wvalid   <= wvalid_nxt;
      bready   <= bready_nxt;
      arid     <= arid_nxt;
      araddr   <= araddr_nxt;
      arlen    <= arlen_nxt;
      arsize   <= arsize_nxt;
      arburst  <= arburst_nxt;
      arlock   <= arlock_nxt;
      arcache  <= arcache_nxt;
      arprot   <= arprot_nxt;
      arqos    <= arqos_nxt;
      arregion <= arregion_nxt;
      arvalid  <= arvalid_nxt;
      rready   <= rready_nxt;
    end
  end else begin : g_subordinate
    always @(drive_count) begin
      awready <= awready_nxt;
      wready  <= wready_nxt;
      bid     <= bid_nxt;
      bresp   <= bresp_nxt;
      bvalid  <= bvalid_nxt;
      arready <= arready_nxt;
      rid     <= rid_nxt;
      rdata   <= rdata_nxt;
      rresp   <= rresp_nxt;
      rlast   <= rlast_nxt;
      rvalid  <= rvalid_nxt;
    end
  end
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

  // Testbench drives
  logic         tx_valid_nxt;
  logic [  1:0] tx_class_nxt;
  logic [511:0] tx_data_nxt;
  logic [  3:0] rx_credit_nxt;
  int           drive_count;

  always @(drive_count) begin
    tx_valid  <= tx_valid_nxt;
    tx_class  <= tx_class_nxt;
    tx_data   <= tx_data_nxt;
    rx_credit <= rx_credit_nxt;
  end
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

  // Testbench drives
  logic         tx_tvalid_nxt;
  logic [511:0] tx_tdata_nxt;
  logic [ 63:0] tx_tkeep_nxt;
  logic         tx_tlast_nxt;
  logic         rx_tready_nxt;
  int           drive_count;

  always @(drive_count) begin
    tx_tvalid <= tx_tvalid_nxt;
    tx_tdata  <= tx_tdata_nxt;
    tx_tkeep  <= tx_tkeep_nxt;
    tx_tlast  <= tx_tlast_nxt;
    rx_tready <= rx_tready_nxt;
  end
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
