// ============================================================================
// hsd_csr.sv : APB4 register file and remote register window
// ============================================================================

module hsd_csr
  import hsd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_apb_psel,
    input  logic                            i_apb_penable,
    input  logic                            i_apb_pwrite,
    input  logic           [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic           [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic           [           3:0] i_apb_pstrb,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [           2:0] i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [APB_DATA_W-1:0] o_apb_prdata,
    output logic                            o_apb_pready,
    output logic                            o_apb_pslverr,
    output logic                            o_irq,
    output csr_cfg_t                        o_cfg,
    input  csr_evt_t                        i_evt,
    input  ltsm_state_e                     i_state,
    input  retrain_cause_e                  i_retrain_cause,
    input  logic                            i_link_up,
    input  logic                            i_tx_half,
    input  logic                            i_rx_half,
    input  lane_map_t                       i_tx_map,
    input  lane_map_t                       i_rx_map,
    input  phy_mask_t                       i_clk_good,
    input  phy_mask_t                       i_lane_pass,
    input  phy_mask_t                       i_lane_locked,
    input  phy_mask_t                       i_lane_deskewed,
    input  phy_codes_t                      i_data_code,
    input  phy_codes_t                      i_mon_code,
    input  phy_codes_t                      i_eye_lo,
    input  phy_codes_t                      i_eye_hi,
    input  pool_vec_t                       i_cred_avail,
    output logic                            o_rreq_valid,
    output sb_payload_t                     o_rreq_payload,
    input  logic                            i_rreq_ready,
    input  logic                            i_rrsp_valid,
    input  sb_payload_t                     i_rrsp_payload,
    input  logic                            i_rreq_fail,
    input  logic                            i_rind_valid,
    input  sb_payload_t                     i_rind_payload,
    output logic                            o_rind_rsp_valid,
    output sb_payload_t                     o_rind_rsp_payload,
    input  logic                            i_sel_mode,
    input  logic                            i_unacked_valid,
    input  logic           [   UNACK_W-1:0] i_unacked_count,
    input  phy_mask_t                       i_move_done,
    input  phy_mask_t                       i_move_fail,
    input  pm_tx_state_e                    i_pm_tx_state,
    input  pm_rx_state_e                    i_pm_rx_state,
    input  pm_exit_cause_e                  i_pm_exit_cause,
    input  logic                            i_pm_partner_support,
    input  pm_exit_t                        i_pm_partner_blocks,
    input  logic                            i_pm_hold,
    input  logic                            i_pm_partner_hold
);

  typedef logic [APB_DATA_W-1:0] data_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam data_t ID_VALUE = 32'h4853_4432;
  localparam data_t VERSION_VALUE = 32'h0001_0002;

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

  localparam int unsigned NUM_MAP_WORDS = NUM_DATA_LANES / 4;
  localparam int unsigned NUM_LINK_COUNTERS = 31;
  localparam int unsigned NUM_PM_COUNTERS = 6;
  localparam int unsigned NUM_COUNTERS = NUM_LINK_COUNTERS + NUM_PM_COUNTERS;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned NUM_IRQ = 8;
  localparam int unsigned WINDOW_BIT = APB_ADDR_W - 1;
  localparam int unsigned LINK_SEL_MODE_BIT = 12;

  localparam addr_t A_TX_MAP_END = A_TX_MAP + addr_t'(4 * NUM_MAP_WORDS);
  localparam addr_t A_RX_MAP_END = A_RX_MAP + addr_t'(4 * NUM_MAP_WORDS);
  localparam addr_t A_CRED_END = A_CRED + addr_t'(4 * NUM_CLASSES);
  localparam addr_t A_COUNTER_END = A_COUNTER + addr_t'(4 * NUM_LINK_COUNTERS);
  localparam addr_t A_PM_COUNTER_END = A_PM_COUNTER + addr_t'(4 * NUM_PM_COUNTERS);
  localparam addr_t A_LANE_END = A_LANE + addr_t'(8 * NUM_PHY_LANES);
  localparam addr_t A_LANE_MOVE_END = A_LANE_MOVE + addr_t'(4 * NUM_PHY_LANES);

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
    R_PM_STATUS
  } reg_e;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    reg_e   kind;
    index_t index;
    logic   writable;
  } decode_t;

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
          end
        end
      end
    endcase
    return d;
  endfunction

  // ==========================================================================
  // Port enable and APB capture
  // ==========================================================================

  // The APB request is registered before it is decoded, so the decode starts
  // from a register instead of an input that arrives late in the cycle. This
  // costs a local access its second wait state.
  logic        port_en_r;
  logic        loc_busy_r;
  logic        apb_valid_r;
  logic        apb_write_r;
  addr_t       apb_addr_r;
  data_t       apb_wdata_r;
  logic  [3:0] apb_strb_r;
  logic        apb_take;
  logic        pready_r;

  assign apb_take = i_apb_psel && !loc_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r <= 1'b0;
    end else begin
      port_en_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loc_busy_r <= 1'b0;
    end else if (apb_take) begin
      loc_busy_r <= 1'b1;
    end else if (pready_r) begin
      loc_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (apb_take) begin
      apb_write_r <= i_apb_pwrite;
      apb_addr_r  <= i_apb_paddr;
      apb_wdata_r <= i_apb_pwdata;
      apb_strb_r  <= i_apb_pstrb;
    end
  end

  // ==========================================================================
  // Request selection
  // ==========================================================================

  // Requests are served in arrival order. A captured local access and a
  // remote request in the same cycle go local first, and the remote one waits
  // in rem_pend_r for at most one cycle.
  logic     rem_pend_r;
  sb_rreq_t rem_hold_r;
  sb_rreq_t rind;
  // Reserved request bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  sb_rreq_t rem_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     take_loc;
  logic     take_rem;

  assign rind     = sb_rreq_t'(i_rind_payload);
  assign take_rem = rem_pend_r || (i_rind_valid && !apb_valid_r);
  assign take_loc = apb_valid_r && !rem_pend_r;
  assign rem_req  = rem_pend_r ? rem_hold_r : rind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_valid_r <= 1'b0;
      rem_pend_r  <= 1'b0;
    end else begin
      apb_valid_r <= apb_take || (apb_valid_r && !take_loc);
      rem_pend_r  <= i_rind_valid && take_loc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rind_valid) rem_hold_r <= rind;
  end

  // ==========================================================================
  // Decode stage
  // ==========================================================================

  logic                     d_valid_r;
  logic                     d_remote_r;
  logic                     d_window_r;
  logic                     d_write_r;
  data_t                    d_wdata_r;
  logic    [           3:0] d_strb_r;
  logic    [WINDOW_BIT-1:0] d_addr_r;
  reg_e                     d_kind_r;
  index_t                   d_index_r;
  logic                     d_err_r;

  addr_t                    sel_addr;
  logic                     sel_write;
  decode_t                  sel_dec;
  logic                     sel_window;

  always_comb begin
    sel_addr   = take_rem ? rem_req.addr : apb_addr_r;
    sel_write  = take_rem ? rem_req.write : apb_write_r;
    sel_window = sel_addr[WINDOW_BIT];
    sel_dec    = decode(sel_addr);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r  <= 1'b0;
      d_remote_r <= 1'b0;
    end else begin
      d_valid_r  <= take_rem || take_loc;
      d_remote_r <= take_rem;
    end
  end

  always_ff @(posedge i_clk) begin
    d_window_r <= sel_window;
    d_write_r  <= sel_write;
    d_wdata_r  <= take_rem ? rem_req.wdata : apb_wdata_r;
    d_strb_r   <= take_rem ? rem_req.strb : apb_strb_r;
    d_addr_r   <= sel_addr[WINDOW_BIT-1:0];
    d_kind_r   <= sel_dec.kind;
    d_index_r  <= sel_dec.index;
    // Partner requests into the partner window are refused, not forwarded
    d_err_r    <= (sel_dec.kind == R_NONE) || (sel_write && !sel_dec.writable);
  end

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

  logic  e_local;
  logic  e_exec;
  logic  e_write;
  logic  e_read;
  data_t wmask;

  // Local window accesses go to the sideband instead of the register file
  assign e_local = d_valid_r && !(d_window_r && !d_remote_r);
  assign e_exec  = e_local && !(d_window_r || d_err_r);
  assign e_write = e_exec && d_write_r;
  assign e_read  = e_exec && !d_write_r;

  always_comb begin
    for (int b = 0; b < 4; b++) wmask[8*b+:8] = {8{d_strb_r[b]}};
  end

  function automatic data_t merge(input data_t old_value, input data_t new_value,
                                  input data_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  data_t    ctrl_r;
  data_t    crc_burst_r;
  data_t    timers_r;
  data_t    sb_cfg_r;
  data_t    eye_cfg_r;
  data_t    wrr_r;
  logic     sw_retrain_r;
  data_t    pm_ctrl_r;
  data_t    pm_entry_r;
  data_t    pm_timers_r;
  logic     pm_sw_exit_r;
  logic     pm_sw_exit_nxt;
  pm_exit_t pm_exit_blocks;

  localparam data_t CTRL_MASK = 32'h0000_01F1;
  localparam data_t CRC_BURST_MASK = 32'h0000_FF0F;
  localparam data_t TIMERS_MASK = 32'h03FF_0FFF;
  localparam data_t SB_CFG_MASK = 32'h000F_FFFF;
  localparam data_t EYE_CFG_MASK = 32'h0000_007F;
  localparam data_t WRR_MASK = 32'h0000_0FFF;
  localparam data_t PM_CTRL_MASK = 32'h0000_00F1;
  localparam data_t PM_ENTRY_MASK = 32'h0000_FFFF;
  localparam data_t PM_TIMERS_MASK = 32'hFFFF_FFFF;

  localparam data_t PM_CTRL_RESET = data_t'({pm_exit_t'(PM_EXIT_DEFAULT), 3'b000, 1'b1});
  localparam data_t PM_ENTRY_RESET = data_t'(PM_ENTRY_DEFAULT);
  localparam data_t PM_TIMERS_RESET = {pm_time_t'(PM_STAY_DEFAULT), pm_time_t'(PM_REFRESH_DEFAULT)};
  localparam int unsigned PM_EXIT_BIT = 8;

  // A write of 1 to PM_CTRL.EXIT is a request, never stored
  assign pm_sw_exit_nxt = e_write && (d_kind_r == R_PM_CTRL) && d_strb_r[PM_EXIT_BIT/8]
                       && d_wdata_r[PM_EXIT_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r       <= 32'h0000_0131;
      crc_burst_r  <= 32'h0000_4004;
      timers_r     <= 32'h0100_0200;
      sb_cfg_r     <= 32'h0008_1000;
      eye_cfg_r    <= 32'h0000_0008;
      wrr_r        <= 32'h0000_0111;
      sw_retrain_r <= 1'b0;
      pm_ctrl_r    <= PM_CTRL_RESET;
      pm_entry_r   <= PM_ENTRY_RESET;
      pm_timers_r  <= PM_TIMERS_RESET;
      pm_sw_exit_r <= 1'b0;
    end else begin
      sw_retrain_r <= 1'b0;
      pm_sw_exit_r <= pm_sw_exit_nxt;
      if (e_write) begin
        unique case (d_kind_r)
          R_CTRL: begin
            ctrl_r       <= merge(ctrl_r, d_wdata_r, wmask & CTRL_MASK);
            sw_retrain_r <= d_strb_r[0] && d_wdata_r[1];
          end
          R_CRC_BURST: crc_burst_r <= merge(crc_burst_r, d_wdata_r, wmask & CRC_BURST_MASK);
          R_TIMERS:    timers_r <= merge(timers_r, d_wdata_r, wmask & TIMERS_MASK);
          R_SB_CFG:    sb_cfg_r <= merge(sb_cfg_r, d_wdata_r, wmask & SB_CFG_MASK);
          R_EYE_CFG:   eye_cfg_r <= merge(eye_cfg_r, d_wdata_r, wmask & EYE_CFG_MASK);
          R_WRR:       wrr_r <= merge(wrr_r, d_wdata_r, wmask & WRR_MASK);
          R_PM_CTRL:   pm_ctrl_r <= merge(pm_ctrl_r, d_wdata_r, wmask & PM_CTRL_MASK);
          R_PM_ENTRY:  pm_entry_r <= merge(pm_entry_r, d_wdata_r, wmask & PM_ENTRY_MASK);
          R_PM_TIMERS: pm_timers_r <= merge(pm_timers_r, d_wdata_r, wmask & PM_TIMERS_MASK);
          default:     ;
        endcase
      end
    end
  end

  // Exit lengths below the minimum are stored as written and used as the minimum
  assign pm_exit_blocks = (pm_ctrl_r[7:4] < pm_exit_t'(PM_EXIT_MIN)) ? pm_exit_t'(PM_EXIT_MIN)
                                                                     : pm_ctrl_r[7:4];

  always_comb begin
    o_cfg                  = '0;
    o_cfg.train_enable     = ctrl_r[0];
    o_cfg.sw_retrain       = sw_retrain_r;
    o_cfg.retrain_limit    = ctrl_r[7:4];
    o_cfg.crc_burst_count  = crc_burst_r[3:0];
    o_cfg.crc_burst_window = crc_burst_r[15:8];
    o_cfg.replay_timeout   = timers_r[11:0];
    o_cfg.nak_timeout      = timers_r[25:16];
    o_cfg.sb_timeout       = sb_cfg_r[15:0];
    o_cfg.sb_retry_limit   = sb_cfg_r[19:16];
    o_cfg.eye_min_width    = eye_cfg_r[CODE_W-1:0];
    o_cfg.sel_enable       = ctrl_r[8];
    o_cfg.pm_enable        = pm_ctrl_r[0];
    o_cfg.pm_exit_blocks   = pm_exit_blocks;
    o_cfg.pm_entry_time    = pm_entry_r[15:0];
    o_cfg.pm_refresh       = pm_timers_r[15:0];
    o_cfg.pm_stay          = pm_timers_r[31:16];
    o_cfg.pm_sw_exit       = pm_sw_exit_r;
    for (int p = 0; p < NUM_PROTOCOLS; p++) o_cfg.wrr_weight[p] = wrr_r[4*p+:4];
  end

  // ==========================================================================
  // Events, counters and interrupts
  // ==========================================================================

  logic      [ NUM_COUNTERS-1:0]                 count_clear;
  phy_mask_t                                     move_clear;
  logic      [ NUM_COUNTERS-1:0][APB_DATA_W-1:0] count;
  logic      [NUM_PHY_LANES-1:0][APB_DATA_W-1:0] move_count;
  logic      [      NUM_IRQ-1:0]                 irq_set;
  logic      [      NUM_IRQ-1:0]                 irq_status_r;
  logic      [      NUM_IRQ-1:0]                 irq_enable_r;

  // Events that only count are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  csr_evt_t                                      evt_sampled;
  /* verilator lint_on UNUSEDSIGNAL */

  // A read clears its counter at the end of the execute cycle
  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      count_clear[i] = e_read && (d_kind_r == R_COUNTER) && (int'(d_index_r) == i);
    end
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      move_clear[l] = e_read && (d_kind_r == R_LANE_MOVE) && (int'(d_index_r) == l);
    end
  end

  hsd_csr_counters #(
      .NUM_COUNTERS(NUM_COUNTERS)
  ) u_counters (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_evt          (i_evt),
      .i_unacked_valid(i_unacked_valid),
      .i_unacked_count(i_unacked_count),
      .i_move_done    (i_move_done),
      .i_move_fail    (i_move_fail),
      .i_count_clear  (count_clear),
      .i_move_clear   (move_clear),
      .o_evt          (evt_sampled),
      .o_count        (count),
      .o_move         (move_count)
  );

  assign irq_set = {
    evt_sampled.lane_fail,
    evt_sampled.replay,
    evt_sampled.sb_give_up,
    evt_sampled.crc_err,
    evt_sampled.train_fail,
    evt_sampled.retrain,
    evt_sampled.link_down,
    evt_sampled.link_up
  };

  // Write one to clear; a new event wins over the clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      logic [NUM_IRQ-1:0] clear_bits;
      clear_bits = '0;
      if (e_write && (d_kind_r == R_IRQ_STATUS))
        clear_bits = d_wdata_r[NUM_IRQ-1:0] & wmask[NUM_IRQ-1:0];
      irq_status_r <= (irq_status_r & ~clear_bits) | irq_set;
      if (e_write && (d_kind_r == R_IRQ_ENABLE)) begin
        irq_enable_r <= merge(APB_DATA_W'(irq_enable_r), d_wdata_r, wmask) [NUM_IRQ-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_irq <= 1'b0;
    else o_irq <= |(irq_status_r & irq_enable_r);
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  data_t       rdata;
  logic  [4:0] lane;
  data_t       pm_status;
  data_t       lane_status;
  data_t       lane_eye;
  data_t       cred_word;
  data_t       count_word;
  data_t       move_word;

  assign lane = d_index_r[4:0];

  always_comb begin
    pm_status        = '0;
    pm_status[2:0]   = i_pm_tx_state;
    pm_status[6:4]   = i_pm_rx_state;
    pm_status[10:8]  = i_pm_exit_cause;
    pm_status[12]    = i_pm_partner_support;
    pm_status[19:16] = i_pm_partner_blocks;
    pm_status[20]    = i_pm_hold;
    pm_status[21]    = i_pm_partner_hold;
  end

  // Lane and class selects compare every index, so an index past the last
  // lane or class reads zero instead of an undefined element.
  always_comb begin
    lane_status = '0;
    lane_eye    = '0;
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      if (lane == 5'(l)) begin
        lane_status[0]     = i_clk_good[l];
        lane_status[1]     = i_lane_pass[l];
        lane_status[2]     = i_lane_locked[l];
        lane_status[3]     = i_lane_deskewed[l];
        lane_status[14:8]  = i_data_code[l];
        lane_status[22:16] = i_mon_code[l];
        lane_eye[6:0]      = i_eye_lo[l];
        lane_eye[14:8]     = i_eye_hi[l];
        lane_eye[22:16]    = (i_eye_hi[l] >= i_eye_lo[l]) ? i_eye_hi[l] - i_eye_lo[l] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    count_word = '0;
    move_word  = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (d_index_r == index_t'(i)) count_word = count[i];
    end
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      if (lane == 5'(l)) move_word = move_count[l];
    end
  end

  always_comb begin
    cred_word = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (d_index_r[2:0] == 3'(c)) cred_word = APB_DATA_W'(i_cred_avail[c]);
    end
  end

  always_comb begin
    rdata = '0;
    unique case (d_kind_r)
      R_ID: rdata = ID_VALUE;
      R_VERSION: rdata = VERSION_VALUE;
      R_CTRL: rdata = ctrl_r;
      R_CRC_BURST: rdata = crc_burst_r;
      R_TIMERS: rdata = timers_r;
      R_SB_CFG: rdata = sb_cfg_r;
      R_EYE_CFG: rdata = eye_cfg_r;
      R_WRR: rdata = wrr_r;
      R_LINK: begin
        rdata = {20'd0, i_retrain_cause, 1'b0, i_rx_half, i_tx_half, i_link_up, i_state};
        rdata[LINK_SEL_MODE_BIT] = i_sel_mode;
      end
      R_IRQ_STATUS: rdata = APB_DATA_W'(irq_status_r);
      R_IRQ_ENABLE: rdata = APB_DATA_W'(irq_enable_r);
      R_TX_MAP: begin
        for (int k = 0; k < 4; k++) rdata[8*k+:8] = 8'(i_tx_map[4*d_index_r[1:0]+k]);
      end
      R_RX_MAP: begin
        for (int k = 0; k < 4; k++) rdata[8*k+:8] = 8'(i_rx_map[4*d_index_r[1:0]+k]);
      end
      R_CRED: rdata = cred_word;
      R_COUNTER: rdata = count_word;
      R_LANE_STATUS: rdata = lane_status;
      R_LANE_EYE: rdata = lane_eye;
      R_LANE_MOVE: rdata = move_word;
      R_PM_CTRL: rdata = pm_ctrl_r;
      R_PM_ENTRY: rdata = pm_entry_r;
      R_PM_TIMERS: rdata = pm_timers_r;
      R_PM_STATUS: rdata = pm_status;
      default: rdata = '0;
    endcase
  end

  // ==========================================================================
  // Completion and remote window
  // ==========================================================================

  logic            win_wait_r;
  logic            rreq_valid_r;
  sb_rreq_t        rreq_r;
  // Reserved response bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  sb_rrsp_t        rrsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            win_start;
  logic            win_done;
  logic            win_refused;
  logic     [15:0] accept_wait_r;
  logic            pslverr_r;
  data_t           prdata_r;
  logic            rsp_valid_r;
  sb_rrsp_t        rsp_r;

  assign rrsp        = sb_rrsp_t'(i_rrsp_payload);
  assign win_start   = d_valid_r && !d_remote_r && d_window_r && (d_addr_r[1:0] == 2'b00);
  assign win_done    = win_wait_r && !rreq_valid_r && (i_rrsp_valid || i_rreq_fail);

  // A request the sideband does not take within its own timeout is dropped,
  // so APB cannot hang before the sideband handshake or without a partner.
  assign win_refused = rreq_valid_r && !i_rreq_ready && (accept_wait_r >= sb_cfg_r[15:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || win_start) accept_wait_r <= '0;
    else if (rreq_valid_r && (accept_wait_r != '1)) accept_wait_r <= accept_wait_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_wait_r   <= 1'b0;
      rreq_valid_r <= 1'b0;
      pready_r     <= 1'b0;
      pslverr_r    <= 1'b0;
      prdata_r     <= '0;
      rsp_valid_r  <= 1'b0;
      rsp_r        <= '0;
      rreq_r       <= '0;
    end else begin
      pready_r    <= 1'b0;
      rsp_valid_r <= 1'b0;

      // Local register file access
      if (d_valid_r && !d_remote_r && !d_window_r) begin
        pready_r  <= 1'b1;
        pslverr_r <= d_err_r;
        prdata_r  <= (d_err_r || d_write_r) ? '0 : rdata;
      end

      // Partner request
      if (d_valid_r && d_remote_r) begin
        rsp_valid_r <= 1'b1;
        rsp_r       <= '0;
        rsp_r.error <= d_err_r || d_window_r;
        rsp_r.rdata <= (d_err_r || d_window_r || d_write_r) ? '0 : rdata;
      end

      // Local access to the partner window; misaligned ones fail here
      if (d_valid_r && !d_remote_r && d_window_r && (d_addr_r[1:0] != 2'b00)) begin
        pready_r  <= 1'b1;
        pslverr_r <= 1'b1;
        prdata_r  <= '0;
      end
      if (win_start) begin
        win_wait_r   <= 1'b1;
        rreq_valid_r <= 1'b1;
        rreq_r       <= '0;
        rreq_r.write <= d_write_r;
        rreq_r.addr  <= {1'b0, d_addr_r};
        rreq_r.wdata <= d_write_r ? d_wdata_r : '0;
        rreq_r.strb  <= d_write_r ? d_strb_r : '0;
      end else if (rreq_valid_r && i_rreq_ready) begin
        rreq_valid_r <= 1'b0;
      end else if (win_refused) begin
        rreq_valid_r <= 1'b0;
        win_wait_r   <= 1'b0;
        pready_r     <= 1'b1;
        pslverr_r    <= 1'b1;
        prdata_r     <= '0;
      end
      if (win_done) begin
        win_wait_r <= 1'b0;
        pready_r   <= 1'b1;
        pslverr_r  <= i_rreq_fail || rrsp.error;
        prdata_r   <= (i_rreq_fail || rrsp.error || rreq_r.write) ? '0 : rrsp.rdata;
      end
    end
  end

  assign o_apb_pready       = port_en_r && pready_r;
  assign o_apb_pslverr      = port_en_r && pready_r && pslverr_r;
  assign o_apb_prdata       = prdata_r;
  assign o_rreq_valid       = rreq_valid_r;
  assign o_rreq_payload     = sb_payload_t'(rreq_r);
  assign o_rind_rsp_valid   = rsp_valid_r;
  assign o_rind_rsp_payload = sb_payload_t'(rsp_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Judged two edges late, so that a master which ends its access with the
  // reset input is excused by the reset, which reaches this unit two edges
  // after the input
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (i_apb_psel && i_apb_penable && !o_apb_pready) ##3 1'b1 |->
      $past(
      i_apb_psel, 2
  ) && ($past(
      i_apb_paddr, 2
  ) == $past(
      i_apb_paddr, 3
  )) && ($past(
      i_apb_pwrite, 2
  ) == $past(
      i_apb_pwrite, 3
  )))
  else $error("hsd_csr: APB request changed before PREADY");
  a_one_local :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) apb_take |-> !apb_valid_r)
  else $error("hsd_csr: second local access taken");
  a_pready_enabled :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) pready_r |-> port_en_r)
  else $error("hsd_csr: PREADY raised before the port was enabled");
  a_rem_not_lost :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rind_valid |-> !rem_pend_r)
  else $error("hsd_csr: partner request while one is waiting");
  a_rreq_hold :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_rreq_valid && !i_rreq_ready && !win_refused |=> o_rreq_valid && $stable(
      o_rreq_payload
  ))
  else $error("hsd_csr: remote request changed before ready");
  a_rsp_bound :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_rind_valid |-> ##[2:3] o_rind_rsp_valid)
  else $error("hsd_csr: partner request not answered within three cycles");
  a_no_stray_rsp :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rrsp_valid |-> win_wait_r)
  else $error("hsd_csr: remote response without a request");
  a_pm_exit_min :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_cfg.pm_exit_blocks >= pm_exit_t'(PM_EXIT_MIN))
  else $error("hsd_csr: exit length below the minimum");
`endif

endmodule
