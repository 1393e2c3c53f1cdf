// ============================================================================
// hsd_csr_pkg.sv : register map and address decode
// ============================================================================

package hsd_csr_pkg;

  import hsd_pkg::*;

  typedef logic [APB_DATA_W-1:0] data_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  localparam int unsigned WINDOW_BIT = APB_ADDR_W - 1;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam data_t ID_VALUE = 32'h4853_4432;
  localparam data_t VERSION_VALUE = 32'h0001_0003;

  localparam addr_t A_ID = 16'h0000;
  localparam addr_t A_VERSION = 16'h0004;
  localparam addr_t A_CTRL = 16'h0008;
  localparam addr_t A_CRC_BURST = 16'h000C;
  localparam addr_t A_TIMERS = 16'h0010;
  localparam addr_t A_SB_CFG = 16'h0014;
  localparam addr_t A_EYE_CFG = 16'h0018;
  localparam addr_t A_WRR = 16'h001C;
  localparam addr_t A_LINK = 16'h0020;
  localparam addr_t A_IRQ_STATUS = 16'h0024;
  localparam addr_t A_IRQ_ENABLE = 16'h0028;
  localparam addr_t A_TX_MAP = 16'h0030;
  localparam addr_t A_RX_MAP = 16'h0040;
  localparam addr_t A_CRED = 16'h0060;
  localparam addr_t A_COUNTER = 16'h0080;
  localparam addr_t A_LANE = 16'h0100;
  localparam addr_t A_LANE_MOVE = 16'h0190;
  localparam addr_t A_PM_CTRL = 16'h01E0;
  localparam addr_t A_PM_ENTRY = 16'h01E4;
  localparam addr_t A_PM_TIMERS = 16'h01E8;
  localparam addr_t A_PM_STATUS = 16'h01EC;
  localparam addr_t A_PM_COUNTER = 16'h01F0;
  localparam addr_t A_FEC_CTRL = 16'h0208;
  localparam addr_t A_FEC_STATUS = 16'h020C;
  localparam addr_t A_FEC_COUNTER = 16'h0210;

  // Bonded link, decoded in both builds
  localparam addr_t A_LINK_WIDTH = 16'h0260;
  localparam addr_t A_SKEW = 16'h0264;
  localparam addr_t A_PARITY1 = 16'h0268;
  localparam addr_t A_TX_MAP_HIGH = 16'h0270;
  localparam addr_t A_RX_MAP_HIGH = 16'h0280;
  localparam addr_t A_LANE_HIGH = 16'h0300;
  localparam addr_t A_LANE_MOVE_HIGH = 16'h0390;
  localparam addr_t A_FEC_LANE_HIGH = 16'h0400;

  localparam int unsigned NUM_MAP_WORDS = NUM_DATA_LANES / 4;
  localparam int unsigned NUM_LINK_COUNTERS = 31;
  localparam int unsigned NUM_PM_COUNTERS = 6;
  localparam int unsigned NUM_FEC_COUNTERS = 2 + NUM_PHY_LANES;
  localparam int unsigned FEC_COUNTER_BASE = NUM_LINK_COUNTERS + NUM_PM_COUNTERS;
  localparam int unsigned NUM_COUNTERS = FEC_COUNTER_BASE + NUM_FEC_COUNTERS;
  localparam int unsigned INDEX_W = 6;

  localparam addr_t A_TX_MAP_END = A_TX_MAP + addr_t'(4 * NUM_MAP_WORDS);
  localparam addr_t A_RX_MAP_END = A_RX_MAP + addr_t'(4 * NUM_MAP_WORDS);
  localparam addr_t A_CRED_END = A_CRED + addr_t'(4 * NUM_CLASSES);
  localparam addr_t A_COUNTER_END = A_COUNTER + addr_t'(4 * NUM_LINK_COUNTERS);
  localparam addr_t A_PM_COUNTER_END = A_PM_COUNTER + addr_t'(4 * NUM_PM_COUNTERS);
  localparam addr_t A_FEC_COUNTER_END = A_FEC_COUNTER + addr_t'(4 * NUM_FEC_COUNTERS);
  localparam addr_t A_LANE_END = A_LANE + addr_t'(8 * NUM_PHY_LANES);
  localparam addr_t A_LANE_MOVE_END = A_LANE_MOVE + addr_t'(4 * NUM_PHY_LANES);
  localparam addr_t A_TX_MAP_HIGH_END = A_TX_MAP_HIGH + addr_t'(4 * NUM_MAP_WORDS);
  localparam addr_t A_RX_MAP_HIGH_END = A_RX_MAP_HIGH + addr_t'(4 * NUM_MAP_WORDS);
  localparam addr_t A_LANE_HIGH_END = A_LANE_HIGH + addr_t'(8 * NUM_PHY_LANES);
  localparam addr_t A_LANE_MOVE_HIGH_END = A_LANE_MOVE_HIGH + addr_t'(4 * NUM_PHY_LANES);
  localparam addr_t A_FEC_LANE_HIGH_END = A_FEC_LANE_HIGH + addr_t'(4 * NUM_PHY_LANES);

  typedef enum logic [4:0] {
    R_NONE,
    R_ID,
    R_VERSION,
    R_CTRL,
    R_CRC_BURST,
    R_TIMERS,
    R_SB_CFG,
    R_EYE_CFG,
    R_WRR,
    R_LINK,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_TX_MAP,
    R_RX_MAP,
    R_CRED,
    R_COUNTER,
    R_LANE_STATUS,
    R_LANE_EYE,
    R_LANE_MOVE,
    R_PM_CTRL,
    R_PM_ENTRY,
    R_PM_TIMERS,
    R_PM_STATUS,
    R_FEC_CTRL,
    R_FEC_STATUS,
    R_LINK_WIDTH,
    R_MODULE_SKEW,
    R_FEC_PARITY1,
    R_FEC_LANE_HIGH
  } reg_e;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    reg_e   kind;
    index_t index;
    logic   writable;
  } decode_t;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  function automatic decode_t decode(input addr_t addr);
    decode_t d;
    d = '{kind: R_NONE, index: '0, writable: 1'b0};
    unique case (addr)
      A_ID:         d.kind = R_ID;
      A_VERSION:    d.kind = R_VERSION;
      A_CTRL:       d = '{kind: R_CTRL, index: '0, writable: 1'b1};
      A_CRC_BURST:  d = '{kind: R_CRC_BURST, index: '0, writable: 1'b1};
      A_TIMERS:     d = '{kind: R_TIMERS, index: '0, writable: 1'b1};
      A_SB_CFG:     d = '{kind: R_SB_CFG, index: '0, writable: 1'b1};
      A_EYE_CFG:    d = '{kind: R_EYE_CFG, index: '0, writable: 1'b1};
      A_WRR:        d = '{kind: R_WRR, index: '0, writable: 1'b1};
      A_LINK:       d.kind = R_LINK;
      A_IRQ_STATUS: d = '{kind: R_IRQ_STATUS, index: '0, writable: 1'b1};
      A_IRQ_ENABLE: d = '{kind: R_IRQ_ENABLE, index: '0, writable: 1'b1};
      A_PM_CTRL:    d = '{kind: R_PM_CTRL, index: '0, writable: 1'b1};
      A_PM_ENTRY:   d = '{kind: R_PM_ENTRY, index: '0, writable: 1'b1};
      A_PM_TIMERS:  d = '{kind: R_PM_TIMERS, index: '0, writable: 1'b1};
      A_PM_STATUS:  d.kind = R_PM_STATUS;
      A_FEC_CTRL:   d = '{kind: R_FEC_CTRL, index: '0, writable: 1'b1};
      A_FEC_STATUS: d.kind = R_FEC_STATUS;
      A_LINK_WIDTH: d.kind = R_LINK_WIDTH;
      A_SKEW:       d.kind = R_MODULE_SKEW;
      A_PARITY1:    d.kind = R_FEC_PARITY1;
      default: begin
        if (addr[1:0] == 2'b00) begin
          if (addr >= A_TX_MAP && addr < A_TX_MAP_END) begin
            d.kind  = R_TX_MAP;
            d.index = index_t'(addr[3:2]);
          end else if (addr >= A_RX_MAP && addr < A_RX_MAP_END) begin
            d.kind  = R_RX_MAP;
            d.index = index_t'(addr[3:2]);
          end else if (addr >= A_CRED && addr < A_CRED_END) begin
            d.kind  = R_CRED;
            d.index = index_t'(addr[4:2]);
          end else if (addr >= A_COUNTER && addr < A_COUNTER_END) begin
            d.kind  = R_COUNTER;
            d.index = index_t'(addr[6:2]);
          end else if (addr >= A_LANE && addr < A_LANE_END) begin
            d.kind  = addr[2] ? R_LANE_EYE : R_LANE_STATUS;
            d.index = index_t'(addr[7:3]);
          end else if (addr >= A_LANE_MOVE && addr < A_LANE_MOVE_END) begin
            d.kind  = R_LANE_MOVE;
            d.index = index_t'(addr[7:2] - A_LANE_MOVE[7:2]);
          end else if (addr >= A_PM_COUNTER && addr < A_PM_COUNTER_END) begin
            // The idle counters follow the link counters in one array. Their
            // word offset is taken from bits 5:2 alone, which wrap at 0x0200.
            d.kind  = R_COUNTER;
            d.index = index_t'(NUM_LINK_COUNTERS) + index_t'(4'(addr[5:2] - A_PM_COUNTER[5:2]));
          end else if (addr >= A_FEC_COUNTER && addr < A_FEC_COUNTER_END) begin
            d.kind  = R_COUNTER;
            d.index = index_t'(FEC_COUNTER_BASE) + index_t'(5'(addr[6:2] - A_FEC_COUNTER[6:2]));
          end else if (addr >= A_TX_MAP_HIGH && addr < A_TX_MAP_HIGH_END) begin
            d.kind  = R_TX_MAP;
            d.index = index_t'({1'b1, addr[3:2]});
          end else if (addr >= A_RX_MAP_HIGH && addr < A_RX_MAP_HIGH_END) begin
            d.kind  = R_RX_MAP;
            d.index = index_t'({1'b1, addr[3:2]});
          end else if (addr >= A_LANE_HIGH && addr < A_LANE_HIGH_END) begin
            d.kind  = addr[2] ? R_LANE_EYE : R_LANE_STATUS;
            d.index = index_t'(NUM_PHY_LANES) + index_t'(addr[7:3]);
          end else if (addr >= A_LANE_MOVE_HIGH && addr < A_LANE_MOVE_HIGH_END) begin
            d.kind  = R_LANE_MOVE;
            d.index = index_t'(NUM_PHY_LANES) + index_t'(addr[7:2] - A_LANE_MOVE_HIGH[7:2]);
          end else if (addr >= A_FEC_LANE_HIGH && addr < A_FEC_LANE_HIGH_END) begin
            // Module 1 lanes have their own counter array, indexed by lane
            // within the module
            d.kind  = R_FEC_LANE_HIGH;
            d.index = index_t'(addr[6:2]);
          end
        end
      end
    endcase
    return d;
  endfunction

  // ==========================================================================
  // Decoded request
  // ==========================================================================

  // exec marks a register file access that passed the decode
  typedef struct packed {
    logic                  valid;
    logic                  remote;
    logic                  window;
    logic                  write;
    data_t                 wdata;
    logic [3:0]            strb;
    logic [WINDOW_BIT-1:0] addr;
    reg_e                  kind;
    index_t                index;
    logic                  err;
    logic                  exec;
    logic                  exec_read;
    logic                  exec_write;
  } csr_req_t;

endpackage
