// ============================================================================
// hsd_tb_apb.svh : APB4 requester
// ============================================================================

// Register offsets and values used by the tests
localparam logic [15:0] REG_ID = 16'h0000;
localparam logic [15:0] REG_VERSION = 16'h0004;
localparam logic [15:0] REG_CTRL = 16'h0008;
localparam logic [15:0] REG_LINK_STATUS = 16'h0020;
localparam logic [15:0] REG_TX_MAP0 = 16'h0030;
localparam logic [15:0] REG_RX_MAP0 = 16'h0040;
localparam logic [15:0] REG_CRED_AVAIL0 = 16'h0060;
localparam logic [15:0] REG_CRC_ERR = 16'h0080;
localparam logic [15:0] REG_REPLAY = 16'h0094;
localparam logic [15:0] REG_RETRAIN = 16'h009C;
localparam logic [15:0] REG_LINK_DOWN = 16'h00A4;
localparam logic [15:0] REG_SB_RETRY = 16'h00AC;
localparam logic [15:0] REG_AXI_DISCARD = 16'h00B4;
localparam logic [15:0] REG_MSG_DISCARD = 16'h00B8;
localparam logic [15:0] REG_ST_DISCARD = 16'h00BC;
localparam logic [15:0] REG_UNMAPPED = 16'h0190;
localparam logic [15:0] REMOTE_WINDOW = 16'h8000;
localparam logic [31:0] ID_VALUE = 32'h4853_4432;
localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
localparam logic [31:0] CTRL_RESET = 32'h0000_0031;
localparam logic [31:0] CTRL_SW_RETRAIN = 32'h0000_0002;

class hsd_tb_apb_agent;
  virtual hsd_tb_apb_if vif;
  int                   die;
  int unsigned          timeout = 100_000;
  int unsigned          accesses;

  // Read of ID whose setup phase is the first cycle after reset
  bit          first_armed;
  int          first_state;
  int unsigned first_wait;
  bit          first_done;

  function new(int die, virtual hsd_tb_apb_if vif);
    this.die = die;
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    int unsigned waited;
    @(posedge vif.i_clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'($urandom());
    @(posedge vif.i_clk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.i_clk);
      waited++;
    end while (vif.pready !== 1'b1 && waited < timeout);
    tb_check(waited < timeout, $sformatf("die %0d: APB access to %h never completed", die, addr));
    if (!addr[15]) begin
      tb_check(
          waited == 2, $sformatf(
          "die %0d: local APB access to %h took %0d access cycles, expected 2", die, addr, waited));
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    drive_idle();
    accesses++;
  endtask

  // Called at every clock edge by the environment
  function void step(bit release_now);
    case (first_state)
      0: begin
        if (first_armed && release_now) begin
          vif.psel    <= 1'b1;
          vif.penable <= 1'b0;
          vif.pwrite  <= 1'b0;
          vif.paddr   <= REG_ID;
          vif.pstrb   <= 4'h0;
          first_state = 1;
        end
      end
      1: begin
        vif.penable <= 1'b1;
        first_wait  = 0;
        first_state = 2;
      end
      default: begin
        first_wait++;
        if (vif.pready === 1'b1 || first_wait > 16) begin
          tb_check(vif.pready === 1'b1 && first_wait == 2 && vif.prdata == ID_VALUE && !vif.pslverr,
                   $sformatf(
                   "die %0d: ID read in the first cycle after reset: ready %b after %0d cycles, data %h, error %b",
                   die,
                   vif.pready,
                   first_wait,
                   vif.prdata,
                   vif.pslverr
                   ));
          drive_idle();
          first_state = 0;
          first_armed = 1'b0;
          first_done  = 1'b1;
        end
      end
    endcase
  endfunction

  task automatic read(input logic [15:0] addr, output logic [31:0] rdata, output bit error);
    transfer(1'b0, addr, '0, 4'h0, rdata, error);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] wdata, output bit error);
    logic [31:0] unused;
    transfer(1'b1, addr, wdata, 4'hF, unused, error);
  endtask
endclass
