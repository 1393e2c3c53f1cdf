// ============================================================================
// hsd_tb_apb.svh : APB4 requester
// ============================================================================

// Register offsets and values used by the tests
localparam logic [15:0] REG_ID = 16'h0000;
localparam logic [15:0] REG_VERSION = 16'h0004;
localparam logic [15:0] REG_CTRL = 16'h0008;
localparam logic [15:0] REG_WRR_WEIGHT = 16'h001C;
localparam logic [15:0] REG_LINK_STATUS = 16'h0020;
localparam logic [15:0] REG_IRQ_STATUS = 16'h0024;
localparam logic [15:0] REG_IRQ_ENABLE = 16'h0028;
localparam logic [15:0] REG_TX_MAP0 = 16'h0030;
localparam logic [15:0] REG_RX_MAP0 = 16'h0040;
localparam logic [15:0] REG_CRED_AVAIL0 = 16'h0060;
localparam logic [15:0] REG_CRC_ERR = 16'h0080;
localparam logic [15:0] REG_REPLAY = 16'h0094;
localparam logic [15:0] REG_RETRAIN = 16'h009C;
localparam logic [15:0] REG_LINK_DOWN = 16'h00A4;
localparam logic [15:0] REG_SB_CRC_ERR = 16'h00A8;
localparam logic [15:0] REG_SB_RETRY = 16'h00AC;
localparam logic [15:0] REG_SB_GIVE_UP = 16'h00B0;
localparam logic [15:0] REG_AXI_DISCARD = 16'h00B4;
localparam logic [15:0] REG_MSG_DISCARD = 16'h00B8;
localparam logic [15:0] REG_ST_DISCARD = 16'h00BC;
localparam logic [15:0] REG_UNMAPPED = 16'h01D8;
localparam logic [15:0] REG_LINK_WIDTH = 16'h0260;
localparam logic [15:0] REG_MODULE_SKEW = 16'h0264;
localparam logic [15:0] REG_FEC_PARITY1 = 16'h0268;
localparam logic [15:0] REG_TX_MAP4 = 16'h0270;
localparam logic [15:0] REG_RX_MAP4 = 16'h0280;
localparam logic [15:0] REMOTE_WINDOW = 16'h8000;
localparam logic [31:0] ID_VALUE = 32'h4853_4432;
localparam logic [31:0] VERSION_VALUE = 32'h0001_0003;
localparam logic [31:0] CTRL_RESET = 32'h0000_0131;
localparam logic [31:0] CTRL_SW_RETRAIN = 32'h0000_0002;

// LINK_STATUS.RETRAIN_CAUSE
typedef enum logic [3:0] {
  CAUSE_NONE           = 4'd0,
  CAUSE_CRC_BURST      = 4'd1,
  CAUSE_LOST_LOCK      = 4'd2,
  CAUSE_EYE_EDGE       = 4'd3,
  CAUSE_REPLAY_TIMEOUT = 4'd4,
  CAUSE_NO_FRAMING     = 4'd5,
  CAUSE_SOFTWARE       = 4'd6,
  CAUSE_PARTNER        = 4'd7,
  CAUSE_MOVE_FAIL      = 4'd8,
  CAUSE_IDLE_EXIT      = 4'd9
} retrain_cause_t;

function automatic retrain_cause_t retrain_cause(input logic [31:0] link_status);
  return retrain_cause_t'(link_status[11:8]);
endfunction

class hsd_tb_apb_op;
  bit          write;
  logic [15:0] addr;
  logic [31:0] wdata;
  logic [31:0] rdata_expected;
  bit          check_data;

  // Data is written, or expected from a read
  function new(bit write, logic [15:0] addr, logic [31:0] data);
    this.write = write;
    this.addr = addr;
    this.wdata = write ? data : '0;
    this.rdata_expected = data;
    this.check_data = !write;
  endfunction
endclass

class hsd_tb_apb_agent;
  virtual hsd_tb_apb_if vif;
  int                   die;
  int unsigned          timeout             = 100_000;
  int unsigned          accesses;

  // Accesses run back to back from the first cycle the fabric may use after
  // reset. A local access whose setup phase is sampled at edge k completes at
  // k+3, but not before R+5.
  hsd_tb_apb_op         first_ops      [$];
  bit                   first_armed;
  int                   first_state;
  int unsigned          first_wait;
  longint               first_setup;
  bit                   first_done;
  longint               first_complete;
  longint               release_edge;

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
    if (!tb_passed(waited < timeout))
      tb_report($sformatf("die %0d: APB access to %h never completed", die, addr));
    if (!addr[15]) begin
      if (!tb_passed(waited == 3))
        tb_report(
            $sformatf(
            "die %0d: local APB access to %h took %0d access cycles, expected 3", die, addr, waited
            ));
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    drive_idle();
    accesses++;
  endtask

  function void drive_setup(hsd_tb_apb_op op);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= op.write;
    vif.paddr   <= op.addr;
    vif.pwdata  <= op.wdata;
    vif.pstrb   <= op.write ? 4'hF : 4'h0;
    vif.pprot   <= 3'($urandom());
  endfunction

  // Called at every clock edge by the environment
  function void step(bit release_now);
    hsd_tb_apb_op op;
    longint       expected;
    case (first_state)
      0: begin
        if (first_armed && release_now && first_ops.size() > 0) begin
          drive_setup(first_ops[0]);
          first_state = 1;
        end
      end
      1: begin
        vif.penable <= 1'b1;
        first_wait  = 0;
        first_setup = g_cycle;
        first_state = 2;
      end
      default: begin
        first_wait++;
        if (vif.pready === 1'b1 || first_wait > 16) begin
          op = first_ops.pop_front();
          expected = first_setup + 3;
          if (expected < release_edge + 5) expected = release_edge + 5;
          if (!tb_passed(
                  vif.pready === 1'b1 && g_cycle == expected && !vif.pslverr &&
                   (!op.check_data || vif.prdata == op.rdata_expected)
              ))
            tb_report($sformatf(
                      "die %0d: %s of %h after reset: ready %b at edge R+%0d, expected R+%0d, data %h (expected %h), error %b",
                      die,
                      op.write ? "write" : "read",
                      op.addr,
                      vif.pready,
                      g_cycle - release_edge,
                      expected - release_edge,
                      vif.prdata,
                      op.rdata_expected,
                      vif.pslverr
                      ));
          if (!first_done) first_complete = g_cycle;
          first_done = 1'b1;
          if (first_ops.size() > 0) begin
            drive_setup(first_ops[0]);
            first_state = 1;
          end else begin
            drive_idle();
            first_state = 0;
            first_armed = 1'b0;
          end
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
