// ============================================================================
// tb_hsd_csr.sv : register file testbench with register model
// ============================================================================

module tb_hsd_csr #(
    parameter int unsigned NUM_MODULES = 1
);
  import hsd_pkg::*;

  localparam longint unsigned WATCHDOG = 1_000_000;

  // Lanes of the build, and lanes for which the register map has room
  localparam int unsigned NUM_LANES = NUM_MODULES * NUM_PHY_LANES;
  localparam int unsigned MAP_LANES = 2 * NUM_PHY_LANES;
  localparam int unsigned UNACK_MAX = 64 * NUM_MODULES;
  localparam int unsigned UNACK_COUNT_W = $clog2(UNACK_MAX + 1);

  // Wait states of a local access, and cycles from its setup phase to the
  // cycle in which it reaches the register file
  localparam int unsigned LOCAL_WAITS = 2;
  localparam int unsigned LOCAL_ARRIVAL = 1;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                               clk = 1'b0;
  logic                               rst_n;
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic           [             15:0] paddr;
  logic           [             31:0] pwdata;
  logic           [              3:0] pstrb;
  logic           [              2:0] pprot;
  logic           [             31:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               irq;
  csr_cfg_t                           cfg;
  csr_evt_t                           evt;
  ltsm_state_e                        state;
  retrain_cause_e                     retrain_cause;
  logic                               link_up;
  logic                               tx_half;
  logic                               rx_half;
  lane_map_t                          tx_map;
  lane_map_t                          rx_map;
  lane_map_t                          tx_map_high;
  lane_map_t                          rx_map_high;
  logic           [  NUM_MODULES-1:0] tx_modules;
  logic           [  NUM_MODULES-1:0] rx_modules;
  logic           [    NUM_LANES-1:0] clk_good;
  logic           [    NUM_LANES-1:0] lane_pass;
  logic           [    NUM_LANES-1:0] lane_locked;
  logic           [    NUM_LANES-1:0] lane_deskewed;
  code_t          [    NUM_LANES-1:0] data_code;
  code_t          [    NUM_LANES-1:0] mon_code;
  code_t          [    NUM_LANES-1:0] eye_lo;
  code_t          [    NUM_LANES-1:0] eye_hi;
  pool_vec_t                          cred_avail;
  logic                               rreq_valid;
  sb_payload_t                        rreq_payload;
  logic                               rreq_ready;
  logic                               rrsp_valid;
  sb_payload_t                        rrsp_payload;
  logic                               rreq_fail;
  logic                               rind_valid;
  sb_payload_t                        rind_payload;
  logic                               rind_rsp_valid;
  sb_payload_t                        rind_rsp_payload;
  logic                               sel_mode;
  logic                               unacked_valid;
  logic           [UNACK_COUNT_W-1:0] unacked_count;
  logic           [    NUM_LANES-1:0] move_done;
  logic           [    NUM_LANES-1:0] move_fail;
  pm_tx_state_e                       pm_tx_state;
  pm_rx_state_e                       pm_rx_state;
  pm_exit_cause_e                     pm_exit_cause;
  logic                               partner_support;
  pm_exit_t                           partner_blocks;
  logic                               own_hold;
  logic                               partner_hold;
  logic                               hold_urgent;
  fec_cnt_t                           fec_cnt;
  fec_cnt_t                           fec_cnt_high;
  logic                               tx_fec;
  logic                               rx_fec;
  logic                               partner_fec_request;
  lane_idx_t                          tx_parity_lane;
  lane_idx_t                          rx_parity_lane;
  lane_idx_t                          tx_parity_high;
  lane_idx_t                          rx_parity_high;
  logic           [             11:0] module_skew;
  logic                               skew_valid;
  logic                               skew_apart;

  // Module 0 in element 0, and module 1 in element 1 of the bonded build
  lane_map_t      [              1:0] tx_map_pair;
  lane_map_t      [              1:0] rx_map_pair;
  fec_cnt_t       [              1:0] fec_cnt_pair;
  lane_idx_t      [              1:0] tx_parity_pair;
  lane_idx_t      [              1:0] rx_parity_pair;

  assign tx_map_pair    = {tx_map_high, tx_map};
  assign rx_map_pair    = {rx_map_high, rx_map};
  assign fec_cnt_pair   = {fec_cnt_high, fec_cnt};
  assign tx_parity_pair = {tx_parity_high, tx_parity_lane};
  assign rx_parity_pair = {rx_parity_high, rx_parity_lane};

  always #5 clk = !clk;

  hsd_csr #(
      .NUM_MODULES(NUM_MODULES)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_apb_psel           (psel),
      .i_apb_penable        (penable),
      .i_apb_pwrite         (pwrite),
      .i_apb_paddr          (paddr),
      .i_apb_pwdata         (pwdata),
      .i_apb_pstrb          (pstrb),
      .i_apb_pprot          (pprot),
      .o_apb_prdata         (prdata),
      .o_apb_pready         (pready),
      .o_apb_pslverr        (pslverr),
      .o_irq                (irq),
      .o_cfg                (cfg),
      .i_evt                (evt),
      .i_state              (state),
      .i_retrain_cause      (retrain_cause),
      .i_link_up            (link_up),
      .i_tx_half            (tx_half),
      .i_rx_half            (rx_half),
      .i_tx_map             (tx_map_pair[NUM_MODULES-1:0]),
      .i_rx_map             (rx_map_pair[NUM_MODULES-1:0]),
      .i_tx_modules         (tx_modules),
      .i_rx_modules         (rx_modules),
      .i_clk_good           (clk_good),
      .i_lane_pass          (lane_pass),
      .i_lane_locked        (lane_locked),
      .i_lane_deskewed      (lane_deskewed),
      .i_data_code          (data_code),
      .i_mon_code           (mon_code),
      .i_eye_lo             (eye_lo),
      .i_eye_hi             (eye_hi),
      .i_cred_avail         (cred_avail),
      .o_rreq_valid         (rreq_valid),
      .o_rreq_payload       (rreq_payload),
      .i_rreq_ready         (rreq_ready),
      .i_rrsp_valid         (rrsp_valid),
      .i_rrsp_payload       (rrsp_payload),
      .i_rreq_fail          (rreq_fail),
      .i_rind_valid         (rind_valid),
      .i_rind_payload       (rind_payload),
      .o_rind_rsp_valid     (rind_rsp_valid),
      .o_rind_rsp_payload   (rind_rsp_payload),
      .i_sel_mode           (sel_mode),
      .i_unacked_valid      (unacked_valid),
      .i_unacked_count      (unacked_count),
      .i_move_done          (move_done),
      .i_move_fail          (move_fail),
      .i_pm_tx_state        (pm_tx_state),
      .i_pm_rx_state        (pm_rx_state),
      .i_pm_exit_cause      (pm_exit_cause),
      .i_pm_partner_support (partner_support),
      .i_pm_partner_blocks  (partner_blocks),
      .i_pm_hold            (own_hold),
      .i_pm_partner_hold    (partner_hold),
      .i_pm_hold_urgent     (hold_urgent),
      .i_fec_cnt            (fec_cnt_pair[NUM_MODULES-1:0]),
      .i_tx_fec             (tx_fec),
      .i_rx_fec             (rx_fec),
      .i_partner_fec_request(partner_fec_request),
      .i_tx_parity_lane     (tx_parity_pair[NUM_MODULES-1:0]),
      .i_rx_parity_lane     (rx_parity_pair[NUM_MODULES-1:0]),
      .i_module_skew        (module_skew),
      .i_module_skew_valid  (skew_valid),
      .i_module_skew_apart  (skew_apart)
  );

  // ==========================================================================
  // Register map, as specified
  // ==========================================================================

  typedef enum int {
    K_RO,
    K_RW,
    K_W1C,
    K_RC
  } access_e;

  typedef struct {
    string           name;
    logic [15:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_t;

  reg_t regs[$];

  localparam logic [15:0] A_IRQ_STATUS = 16'h0024;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0028;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_EYE_CFG = 16'h0018;
  localparam logic [15:0] A_COUNTER = 16'h0080;
  localparam logic [15:0] A_LANE = 16'h0100;
  localparam logic [15:0] A_LANE_MOVE = 16'h0190;
  localparam logic [15:0] A_LINK_STATUS = 16'h0020;
  localparam logic [15:0] A_PM_CTRL = 16'h01E0;
  localparam logic [15:0] A_PM_ENTRY = 16'h01E4;
  localparam logic [15:0] A_PM_TIMERS = 16'h01E8;
  localparam logic [15:0] A_PM_STATUS = 16'h01EC;
  localparam logic [15:0] A_PM_COUNTER = 16'h01F0;
  localparam int unsigned NUM_LINK_COUNTERS = 31;
  localparam int unsigned NUM_PM_COUNTERS = 6;
  localparam int unsigned NUM_FEC_COUNTERS = 20;
  localparam int unsigned NUM_BASE_COUNTERS = NUM_LINK_COUNTERS + NUM_PM_COUNTERS;
  localparam int unsigned C_FEC_LANE_HIGH = NUM_BASE_COUNTERS + NUM_FEC_COUNTERS;
  localparam int unsigned NUM_COUNTERS = C_FEC_LANE_HIGH + NUM_PHY_LANES;
  localparam int unsigned DUT_COUNTERS = C_FEC_LANE_HIGH + NUM_LANES - NUM_PHY_LANES;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0003;
  localparam logic [31:0] CTRL_RESET = 32'h0000_0131;
  localparam int unsigned MOVE_MAX = 16'hFFFF;

  // Idle registers as specified
  localparam logic [31:0] PM_CTRL_RESET = 32'h0000_0051;
  localparam logic [31:0] PM_ENTRY_RESET = 32'h0000_0100;
  localparam logic [31:0] PM_TIMERS_RESET = 32'h0600_1800;
  localparam logic [31:0] PM_CTRL_MASK = 32'h0000_00F1;
  localparam logic [31:0] PM_ENTRY_MASK = 32'h0000_FFFF;
  localparam logic [31:0] PM_TIMERS_MASK = 32'hFFFF_FFFF;
  localparam logic [31:0] PM_CTRL_EXIT = 32'h0000_0100;
  localparam int unsigned PM_EXIT_LEAST = 4;

  // Lane FEC registers as specified
  localparam logic [15:0] A_FEC_CTRL = 16'h0208;
  localparam logic [15:0] A_FEC_STATUS = 16'h020C;
  localparam logic [15:0] A_FEC_COUNTER = 16'h0210;
  localparam logic [15:0] A_UNMAPPED_LAST = 16'h7FFC;
  localparam logic [31:0] FEC_CTRL_RESET = 32'h0000_4000;
  localparam logic [31:0] FEC_CTRL_MASK = 32'h0000_FF01;
  localparam logic [31:0] FEC_STATUS_RESET = 32'h001F_1F00;

  // Bonded link registers as specified
  localparam logic [15:0] A_LINK_WIDTH = 16'h0260;
  localparam logic [15:0] A_MODULE_SKEW = 16'h0264;
  localparam logic [15:0] A_FEC_PARITY1 = 16'h0268;
  localparam logic [15:0] A_TX_MAP_HIGH = 16'h0270;
  localparam logic [15:0] A_RX_MAP_HIGH = 16'h0280;
  localparam logic [15:0] A_LANE_HIGH = 16'h0300;
  localparam logic [15:0] A_LANE_MOVE_HIGH = 16'h0390;
  localparam logic [15:0] A_FEC_LANE_HIGH = 16'h0400;
  localparam logic [31:0] LINK_WIDTH_RESET = 32'(NUM_MODULES) << 24;

  // Counter indices used by directed tests
  localparam int unsigned C_NAK_SENT = 3;
  localparam int unsigned C_MSG_DISCARD = 14;
  localparam int unsigned C_STREAM_DISCARD = 15;
  localparam int unsigned C_SEL_NAK_SENT = 16;
  localparam int unsigned C_SEL_NAK_RCVD = 17;
  localparam int unsigned C_RETRANSMIT = 18;
  localparam int unsigned C_FALLBACK = 19;
  localparam int unsigned C_UNACK_FLITS = 20;
  localparam int unsigned C_MSG_TX_DISCARD = 21;
  localparam int unsigned C_MSG_RX_DISCARD = 25;
  localparam int unsigned C_STREAM_TX_DISCARD = 29;
  localparam int unsigned C_STREAM_RX_DISCARD = 30;
  localparam int unsigned C_PM_ENTRIES = 31;
  localparam int unsigned C_PM_TX_IDLE_CYCLES = 36;
  localparam int unsigned C_FEC_CORRECTED = 37;
  localparam int unsigned C_FEC_UNCORRECTABLE = 38;
  localparam int unsigned C_FEC_LANE = 39;
  localparam int unsigned NUM_IRQ = 8;
  localparam logic [31:0] IRQ_ALL = 32'h0000_00FF;

  string counter_names[NUM_COUNTERS];

  string base_names[NUM_BASE_COUNTERS] = '{
      "CRC_ERR",
      "PROTO_ERR",
      "MARKER_MISS",
      "NAK_SENT",
      "NAK_RCVD",
      "REPLAY",
      "REPLAY_TIMEOUT",
      "RETRAIN",
      "TRAIN_FAIL",
      "LINK_DOWN",
      "SB_CRC_ERR",
      "SB_RETRY",
      "SB_GIVE_UP",
      "AXI_DISCARD",
      "MSG_DISCARD",
      "STREAM_DISCARD",
      "SEL_NAK_SENT",
      "SEL_NAK_RCVD",
      "RETRANSMIT",
      "FALLBACK",
      "UNACK_FLITS",
      "MSG_TX_DISCARD0",
      "MSG_TX_DISCARD1",
      "MSG_TX_DISCARD2",
      "MSG_TX_DISCARD3",
      "MSG_RX_DISCARD0",
      "MSG_RX_DISCARD1",
      "MSG_RX_DISCARD2",
      "MSG_RX_DISCARD3",
      "STREAM_TX_DISCARD",
      "STREAM_RX_DISCARD",
      "PM_ENTRIES",
      "PM_EXITS",
      "PM_REFRESHES",
      "PM_FALSE_WAKES",
      "PM_EXIT_FAILS",
      "PM_TX_IDLE_CYCLES"
  };

  // The link counters start at 0x0080, the idle counters at 0x01F0, the
  // FEC counters at 0x0210 and those of lanes 18 to 35 at 0x0400
  function automatic logic [15:0] counter_addr(int unsigned i);
    if (i < NUM_LINK_COUNTERS) return A_COUNTER + 16'(4 * i);
    if (i < NUM_BASE_COUNTERS) return A_PM_COUNTER + 16'(4 * (i - NUM_LINK_COUNTERS));
    if (i >= C_FEC_LANE_HIGH) return A_FEC_LANE_HIGH + 16'(4 * (i - C_FEC_LANE_HIGH));
    return A_FEC_COUNTER + 16'(4 * (i - NUM_BASE_COUNTERS));
  endfunction

  function automatic int unsigned counter_index(logic [15:0] addr);
    if (addr >= A_FEC_LANE_HIGH) return C_FEC_LANE_HIGH + (addr - A_FEC_LANE_HIGH) / 4;
    if (addr >= A_FEC_COUNTER) return NUM_BASE_COUNTERS + (addr - A_FEC_COUNTER) / 4;
    if (addr >= A_PM_COUNTER) return NUM_LINK_COUNTERS + (addr - A_PM_COUNTER) / 4;
    return (addr - A_COUNTER) / 4;
  endfunction

  // Lanes 0 to 17 and 18 to 35 of the per-lane registers
  function automatic logic [15:0] lane_addr(int unsigned l);
    return (l < NUM_PHY_LANES) ? A_LANE + 16'(8 * l) : A_LANE_HIGH + 16'(8 * (l - NUM_PHY_LANES));
  endfunction

  function automatic logic [15:0] move_addr(int unsigned l);
    return (l < NUM_PHY_LANES) ? A_LANE_MOVE + 16'(4 * l)
                               : A_LANE_MOVE_HIGH + 16'(4 * (l - NUM_PHY_LANES));
  endfunction

  function automatic void add_reg(string name, logic [15:0] addr, access_e access,
                                  logic [31:0] reset, logic [31:0] mask);
    reg_t r;
    r.name   = name;
    r.addr   = addr;
    r.access = access;
    r.reset  = reset;
    r.mask   = mask;
    regs.push_back(r);
  endfunction

  function automatic void build_map();
    foreach (base_names[i]) counter_names[i] = base_names[i];
    counter_names[C_FEC_CORRECTED]     = "FEC_CORRECTED";
    counter_names[C_FEC_UNCORRECTABLE] = "FEC_UNCORRECTABLE";
    for (int p = 0; p < NUM_PHY_LANES; p++)
    counter_names[C_FEC_LANE+p] = $sformatf("FEC_LANE%0d", p);
    for (int p = 0; p < NUM_PHY_LANES; p++)
    counter_names[C_FEC_LANE_HIGH+p] = $sformatf("FEC_LANE%0d", NUM_PHY_LANES + p);
    add_reg("ID", 16'h0000, K_RO, 32'h4853_4432, 32'h0);
    add_reg("VERSION", 16'h0004, K_RO, VERSION_VALUE, 32'h0);
    add_reg("CTRL", 16'h0008, K_RW, CTRL_RESET, 32'h0000_01F1);
    add_reg("CRC_BURST", 16'h000C, K_RW, 32'h0000_4004, 32'h0000_FF0F);
    add_reg("TIMERS", 16'h0010, K_RW, 32'h0100_0200, 32'h03FF_0FFF);
    add_reg("SB_CFG", 16'h0014, K_RW, 32'h0008_1000, 32'h000F_FFFF);
    add_reg("EYE_CFG", 16'h0018, K_RW, 32'h0000_0008, 32'h0000_007F);
    add_reg("WRR_WEIGHT", 16'h001C, K_RW, 32'h0000_0111, 32'h0000_0FFF);
    add_reg("LINK_STATUS", 16'h0020, K_RO, 32'h0, 32'h0);
    add_reg("IRQ_STATUS", 16'h0024, K_W1C, 32'h0, IRQ_ALL);
    add_reg("IRQ_ENABLE", 16'h0028, K_RW, 32'h0, IRQ_ALL);
    for (int i = 0; i < 4; i++)
    add_reg($sformatf("TX_MAP%0d", i), 16'h0030 + 16'(4 * i), K_RO, 32'h0, 32'h0);
    for (int i = 0; i < 4; i++)
    add_reg($sformatf("RX_MAP%0d", i), 16'h0040 + 16'(4 * i), K_RO, 32'h0, 32'h0);
    for (int i = 0; i < 7; i++)
    add_reg($sformatf("CRED_AVAIL%0d", i), 16'h0060 + 16'(4 * i), K_RO, 32'h0, 32'h0);
    for (int i = 0; i < NUM_COUNTERS; i++)
    add_reg(counter_names[i], counter_addr(i), K_RC, 32'h0, 32'h0);
    for (int l = 0; l < MAP_LANES; l++) begin
      add_reg($sformatf("LANE_STATUS%0d", l), lane_addr(l), K_RO, 32'h0, 32'h0);
      add_reg($sformatf("LANE_EYE%0d", l), lane_addr(l) + 16'h4, K_RO, 32'h0, 32'h0);
    end
    for (int l = 0; l < MAP_LANES; l++)
    add_reg($sformatf("LANE_MOVE%0d", l), move_addr(l), K_RC, 32'h0, 32'h0);
    add_reg("PM_CTRL", A_PM_CTRL, K_RW, PM_CTRL_RESET, PM_CTRL_MASK);
    add_reg("PM_ENTRY", A_PM_ENTRY, K_RW, PM_ENTRY_RESET, PM_ENTRY_MASK);
    add_reg("PM_TIMERS", A_PM_TIMERS, K_RW, PM_TIMERS_RESET, PM_TIMERS_MASK);
    add_reg("PM_STATUS", A_PM_STATUS, K_RO, 32'h0, 32'h0);
    add_reg("FEC_CTRL", A_FEC_CTRL, K_RW, FEC_CTRL_RESET, FEC_CTRL_MASK);
    add_reg("FEC_STATUS", A_FEC_STATUS, K_RO, FEC_STATUS_RESET, 32'h0);
    add_reg("LINK_WIDTH", A_LINK_WIDTH, K_RO, LINK_WIDTH_RESET, 32'h0);
    add_reg("MODULE_SKEW", A_MODULE_SKEW, K_RO, 32'h0, 32'h0);
    add_reg("FEC_PARITY1", A_FEC_PARITY1, K_RO, 32'h0, 32'h0);
    for (int i = 4; i < 8; i++) begin
      add_reg($sformatf("TX_MAP%0d", i), A_TX_MAP_HIGH + 16'(4 * (i - 4)), K_RO, 32'h0, 32'h0);
      add_reg($sformatf("RX_MAP%0d", i), A_RX_MAP_HIGH + 16'(4 * (i - 4)), K_RO, 32'h0, 32'h0);
    end
  endfunction

  function automatic int find_reg(logic [15:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return i;
    return -1;
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================

  logic            [       31:0] rw_value                 [logic          [15:0]];
  longint unsigned               cnt_model                [NUM_COUNTERS];
  longint unsigned               move_model               [   MAP_LANES];
  longint unsigned               fail_model               [   MAP_LANES];
  logic            [NUM_IRQ-1:0] irq_model;
  int unsigned                   errors = 0;
  int unsigned                   checks = 0;
  longint unsigned               cycle = 0;
  string                         test_name = "all";
  bit                            fec_status_hidden = 1'b1;
  ltsm_state_e                   last_state = LT_RESET;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic void clear_count_model();
    foreach (cnt_model[i]) cnt_model[i] = 0;
    foreach (move_model[l]) move_model[l] = 0;
    foreach (fail_model[l]) fail_model[l] = 0;
  endfunction

  function automatic void model_reset();
    foreach (regs[i]) if (regs[i].access == K_RW) rw_value[regs[i].addr] = regs[i].reset;
    clear_count_model();
    irq_model = '0;
  endfunction

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  // Lane map fields as seen by software. Logical lanes 0 to 15 are on
  // module 1 when it carries the direction alone, and lanes 16 to 31 show
  // module 1 at 32 lanes and 31 otherwise. The single-module build reads
  // zero for lanes 16 to 31.
  function automatic logic [7:0] map_field(bit tx, int unsigned logical);
    logic [1:0] modules;
    bit         alone;
    logic [7:0] field;
    modules = 2'(tx ? tx_modules : rx_modules);
    alone   = (NUM_MODULES > 1) && (modules == 2'b10);
    field   = '0;
    if (logical < NUM_DATA_LANES) begin
      field[4:0] = alone ? (tx ? tx_map_high[logical] : rx_map_high[logical])
                         : (tx ? tx_map[logical] : rx_map[logical]);
      if (logical == 8 && (tx ? (tx_half && tx_fec) : (rx_half && rx_fec)))
        field[4:0] = alone ? (tx ? tx_parity_high : rx_parity_high)
                           : (tx ? tx_parity_lane : rx_parity_lane);
      field[5] = alone;
    end else if (NUM_MODULES > 1) begin
      field[4:0] = 5'd31;
      if (modules == 2'b11) begin
        field[4:0] = tx ? tx_map_high[logical-16] : rx_map_high[logical-16];
        field[5]   = 1'b1;
      end
    end
    return field;
  endfunction

  function automatic logic [5:0] width_lanes(logic [1:0] modules, logic half);
    if (modules == 2'b11) return 6'd32;
    if (modules != 2'b00) return half ? 6'd8 : 6'd16;
    return 6'd0;
  endfunction

  // Status inputs as seen by software
  function automatic logic [31:0] status_value(logic [15:0] addr);
    logic [31:0] v;
    int unsigned i;
    bit hidden;
    hidden = fec_status_hidden || evt.link_down;
    v = '0;
    if (addr == A_LINK_STATUS) begin
      v[3:0]  = 4'(state);
      v[4]    = link_up;
      v[5]    = tx_half;
      v[6]    = rx_half;
      v[11:8] = 4'(retrain_cause);
      v[12]   = sel_mode;
    end
    if (addr == A_PM_STATUS) begin
      v[2:0]   = 3'(pm_tx_state);
      v[6:4]   = 3'(pm_rx_state);
      v[10:8]  = 3'(pm_exit_cause);
      v[12]    = partner_support;
      v[19:16] = partner_blocks;
      v[20]    = own_hold;
      v[21]    = partner_hold;
      v[22]    = hold_urgent;
    end
    if (addr == A_FEC_STATUS) begin
      v[0]     = tx_fec;
      v[1]     = rx_fec;
      v[2]     = partner_fec_request;
      v[12:8]  = tx_parity_lane;
      v[20:16] = rx_parity_lane;
      if (hidden) v = FEC_STATUS_RESET;
    end
    if (addr == A_LINK_WIDTH) begin
      v = LINK_WIDTH_RESET;
      if (!hidden) begin
        v[5:0]   = width_lanes(2'(tx_modules), tx_half);
        v[13:8]  = width_lanes(2'(rx_modules), rx_half);
        v[17:16] = 2'(tx_modules);
        v[21:20] = 2'(rx_modules);
      end
    end
    if (addr == A_MODULE_SKEW && NUM_MODULES > 1) begin
      v[11:0] = module_skew;
      v[16]   = skew_valid;
      v[17]   = skew_apart;
    end
    if (addr == A_FEC_PARITY1 && NUM_MODULES > 1 && !hidden) begin
      v[0] = tx_fec && tx_modules[NUM_MODULES-1];
      v[1] = rx_fec && rx_modules[NUM_MODULES-1];
      if (v[0]) v[12:8] = tx_parity_high;
      if (v[1]) v[20:16] = rx_parity_high;
    end
    if (addr >= 16'h0030 && addr < 16'h0040) begin
      i = (addr - 16'h0030) / 4;
      for (int k = 0; k < 4; k++) v[8*k+:8] = map_field(1'b1, 4 * i + k);
    end
    if (addr >= 16'h0040 && addr < 16'h0050) begin
      i = (addr - 16'h0040) / 4;
      for (int k = 0; k < 4; k++) v[8*k+:8] = map_field(1'b0, 4 * i + k);
    end
    if (addr >= A_TX_MAP_HIGH && addr < A_TX_MAP_HIGH + 16'h10) begin
      i = 4 + (addr - A_TX_MAP_HIGH) / 4;
      for (int k = 0; k < 4; k++) v[8*k+:8] = map_field(1'b1, 4 * i + k);
    end
    if (addr >= A_RX_MAP_HIGH && addr < A_RX_MAP_HIGH + 16'h10) begin
      i = 4 + (addr - A_RX_MAP_HIGH) / 4;
      for (int k = 0; k < 4; k++) v[8*k+:8] = map_field(1'b0, 4 * i + k);
    end
    if (addr >= 16'h0060 && addr < 16'h007C) v = 32'(cred_avail[(addr-16'h0060)/4]);
    i = MAP_LANES;
    if (addr >= A_LANE && addr < A_LANE + 16'(8 * NUM_PHY_LANES)) i = (addr - A_LANE) / 8;
    if (addr >= A_LANE_HIGH && addr < A_LANE_HIGH + 16'(8 * NUM_PHY_LANES))
      i = NUM_PHY_LANES + (addr - A_LANE_HIGH) / 8;
    if (i < NUM_LANES) begin
      if (addr[2] == 1'b0) begin
        v[0]     = clk_good[i];
        v[1]     = lane_pass[i];
        v[2]     = lane_locked[i];
        v[3]     = lane_deskewed[i];
        v[14:8]  = data_code[i];
        v[22:16] = mon_code[i];
      end else begin
        v[6:0]   = eye_lo[i];
        v[14:8]  = eye_hi[i];
        v[22:16] = (eye_hi[i] >= eye_lo[i]) ? 7'(eye_hi[i] - eye_lo[i] + 1) : 7'd0;
      end
    end
    return v;
  endfunction

  function automatic void randomize_status();
    state         = ltsm_state_e'($urandom % 9);
    retrain_cause = retrain_cause_e'($urandom % 10);
    sel_mode      = $urandom;
    link_up       = $urandom;
    tx_half       = $urandom;
    rx_half       = $urandom;
    clk_good      = NUM_LANES'({$urandom, $urandom});
    lane_pass     = NUM_LANES'({$urandom, $urandom});
    lane_locked   = NUM_LANES'({$urandom, $urandom});
    lane_deskewed = NUM_LANES'({$urandom, $urandom});
    for (int l = 0; l < NUM_DATA_LANES; l++) begin
      tx_map[l]      = 5'($urandom % 18);
      rx_map[l]      = 5'($urandom % 18);
      tx_map_high[l] = 5'($urandom % 18);
      rx_map_high[l] = 5'($urandom % 18);
    end
    tx_modules  = NUM_MODULES'($urandom);
    rx_modules  = NUM_MODULES'($urandom);
    module_skew = 12'($urandom);
    skew_valid  = $urandom;
    skew_apart  = $urandom;
    for (int l = 0; l < NUM_LANES; l++) begin
      data_code[l] = 7'($urandom);
      mon_code[l]  = 7'($urandom);
      eye_lo[l]    = 7'($urandom);
      eye_hi[l]    = ($urandom % 4 == 0) ? 7'($urandom) : eye_lo[l] + 7'($urandom % 40);
    end
    for (int c = 0; c < NUM_CLASSES; c++) cred_avail[c] = 13'($urandom);
    pm_tx_state     = pm_tx_state_e'(3'($urandom));
    pm_rx_state     = pm_rx_state_e'(3'($urandom));
    pm_exit_cause   = pm_exit_cause_e'(3'($urandom));
    partner_support = $urandom;
    partner_blocks  = 4'($urandom);
    own_hold        = $urandom;
    partner_hold    = $urandom;
    hold_urgent     = $urandom;
    randomize_fec_status();
  endfunction

  // FEC in effect goes with a parity lane, and 31 stands for none
  function automatic void randomize_fec_status();
    tx_fec              = $urandom;
    rx_fec              = $urandom;
    partner_fec_request = $urandom;
    tx_parity_lane      = tx_fec ? 5'(($urandom % 2) ? 16 + $urandom % 2 : 8) : 5'd31;
    rx_parity_lane      = rx_fec ? 5'(($urandom % 2) ? 16 + $urandom % 2 : 8) : 5'd31;
    tx_parity_high      = tx_fec ? 5'(($urandom % 2) ? 16 + $urandom % 2 : 8) : 5'd31;
    rx_parity_high      = rx_fec ? 5'(($urandom % 2) ? 16 + $urandom % 2 : 8) : 5'd31;
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(posedge clk);
      #1;
      waits++;
      if (waits > 20000) $fatal(1, "APB access to %h never completed", addr);
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    if (pready) fail("PREADY held after the transfer");
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, output bit err);
    int waits;
    apb(1'b0, addr, 32'h0, 4'h0, data, err, waits);
    if (addr[15] == 1'b0 && waits != LOCAL_WAITS) begin
      fail($sformatf("read of %h took %0d wait states, expected %0d", addr, waits, LOCAL_WAITS));
    end
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                    output bit err);
    logic [31:0] unused;
    int waits;
    apb(1'b1, addr, data, strb, unused, err, waits);
    if (addr[15] == 1'b0 && waits != LOCAL_WAITS) begin
      fail($sformatf("write of %h took %0d wait states, expected %0d", addr, waits, LOCAL_WAITS));
    end
  endtask

  // Expected read of a local register, applying its side effect in the model
  function automatic logic [31:0] expect_read(int idx);
    reg_t r;
    r = regs[idx];
    unique case (r.access)
      K_RW: return rw_value[r.addr];
      K_W1C: return 32'(irq_model);
      K_RC: begin
        int unsigned i;
        logic [31:0] v;
        if (r.addr >= A_LANE_MOVE && r.addr < A_LANE_MOVE + 16'(4 * NUM_PHY_LANES) ||
            r.addr >= A_LANE_MOVE_HIGH && r.addr < A_LANE_MOVE_HIGH + 16'(4 * NUM_PHY_LANES)) begin
          i = (r.addr >= A_LANE_MOVE_HIGH) ? NUM_PHY_LANES + (r.addr - A_LANE_MOVE_HIGH) / 4
                                           : (r.addr - A_LANE_MOVE) / 4;
          v[15:0] = (move_model[i] > MOVE_MAX) ? 16'(MOVE_MAX) : 16'(move_model[i]);
          v[31:16] = (fail_model[i] > MOVE_MAX) ? 16'(MOVE_MAX) : 16'(fail_model[i]);
          move_model[i] = 0;
          fail_model[i] = 0;
        end else begin
          i = counter_index(r.addr);
          v = (cnt_model[i] > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(cnt_model[i]);
          cnt_model[i] = 0;
        end
        return v;
      end
      default: return (r.addr < 16'h0020) ? r.reset : status_value(r.addr);
    endcase
  endfunction

  task automatic check_read(int idx);
    logic [31:0] got;
    logic [31:0] exp;
    bit err;
    rd(regs[idx].addr, got, err);
    exp = expect_read(idx);
    checks++;
    if (err) fail($sformatf("read of %s gave PSLVERR", regs[idx].name));
    if (got !== exp) fail($sformatf("read of %s: %h, expected %h", regs[idx].name, got, exp));
  endtask

  // Exit length in use for a PM_CTRL.EXIT_BLOCKS value
  function automatic logic [3:0] exit_blocks_used(logic [3:0] field);
    return (field < PM_EXIT_LEAST) ? 4'(PM_EXIT_LEAST) : field;
  endfunction

  task automatic check_cfg();
    checks++;
    if (cfg.train_enable !== rw_value[16'h0008][0]) fail("o_cfg.train_enable differs from CTRL");
    if (cfg.retrain_limit !== rw_value[16'h0008][7:4])
      fail("o_cfg.retrain_limit differs from CTRL");
    if (cfg.crc_burst_count !== rw_value[16'h000C][3:0]) fail("o_cfg.crc_burst_count differs");
    if (cfg.crc_burst_window !== rw_value[16'h000C][15:8]) fail("o_cfg.crc_burst_window differs");
    if (cfg.replay_timeout !== rw_value[16'h0010][11:0]) fail("o_cfg.replay_timeout differs");
    if (cfg.nak_timeout !== rw_value[16'h0010][25:16]) fail("o_cfg.nak_timeout differs");
    if (cfg.sb_timeout !== rw_value[16'h0014][15:0]) fail("o_cfg.sb_timeout differs");
    if (cfg.sb_retry_limit !== rw_value[16'h0014][19:16]) fail("o_cfg.sb_retry_limit differs");
    if (cfg.eye_min_width !== rw_value[16'h0018][6:0]) fail("o_cfg.eye_min_width differs");
    for (int p = 0; p < 3; p++) begin
      if (cfg.wrr_weight[p] !== rw_value[16'h001C][4*p+:4])
        fail($sformatf("o_cfg.wrr_weight[%0d] differs", p));
    end
    if (cfg.sel_enable !== rw_value[A_CTRL][8]) fail("o_cfg.sel_enable differs from CTRL");
    if (cfg.sw_retrain !== 1'b0) fail("o_cfg.sw_retrain high outside a write");
    if (cfg.pm_enable !== rw_value[A_PM_CTRL][0]) fail("o_cfg.pm_enable differs from PM_CTRL");
    if (cfg.pm_exit_blocks !== exit_blocks_used(rw_value[A_PM_CTRL][7:4]))
      fail($sformatf(
           "o_cfg.pm_exit_blocks %0d with PM_CTRL.EXIT_BLOCKS %0d",
           cfg.pm_exit_blocks,
           rw_value[A_PM_CTRL][7:4]
           ));
    if (cfg.pm_entry_time !== rw_value[A_PM_ENTRY][15:0]) fail("o_cfg.pm_entry_time differs");
    if (cfg.pm_refresh !== rw_value[A_PM_TIMERS][15:0]) fail("o_cfg.pm_refresh differs");
    if (cfg.pm_stay !== rw_value[A_PM_TIMERS][31:16]) fail("o_cfg.pm_stay differs");
    if (cfg.pm_sw_exit !== 1'b0) fail("o_cfg.pm_sw_exit high outside a write");
    if (cfg.fec_request !== rw_value[A_FEC_CTRL][0]) fail("o_cfg.fec_request differs");
    if (cfg.mismatch_limit !== (rw_value[A_FEC_CTRL][0] ? rw_value[A_FEC_CTRL][15:12]
                                                        : rw_value[A_FEC_CTRL][11:8]))
      fail($sformatf(
           "o_cfg.mismatch_limit %0d with FEC_CTRL %h", cfg.mismatch_limit, rw_value[A_FEC_CTRL]));
  endtask

  // ==========================================================================
  // Events
  // ==========================================================================

  bit              evt_random = 1'b0;
  int unsigned     evt_pct = 20;
  longint unsigned evt_pulses        [NUM_COUNTERS];
  longint unsigned evt_reads         [NUM_COUNTERS];
  longint unsigned move_pulses       [   MAP_LANES];
  longint unsigned fail_pulses       [   MAP_LANES];
  longint unsigned move_reads        [   MAP_LANES];
  longint unsigned fail_reads        [   MAP_LANES];

  typedef int unsigned count_vec_t[NUM_COUNTERS];

  function automatic int unsigned ones(logic [3:0] bits);
    return int'(bits[0]) + int'(bits[1]) + int'(bits[2]) + int'(bits[3]);
  endfunction

  // What each counter adds for one cycle of inputs
  // Module 1 counts come from fec_cnt_high in the bonded build
  function automatic count_vec_t evt_increments(csr_evt_t e, logic valid,
                                                logic [UNACK_COUNT_W-1:0] unacked, fec_cnt_t fec);
    count_vec_t inc;
    inc[0]  = e.crc_err;
    inc[1]  = e.proto_err;
    inc[2]  = e.marker_miss;
    inc[3]  = e.nak_sent;
    inc[4]  = e.nak_rcvd;
    inc[5]  = e.replay;
    inc[6]  = e.replay_timeout;
    inc[7]  = e.retrain;
    inc[8]  = e.train_fail;
    inc[9]  = e.link_down;
    inc[10] = e.sb_crc_err;
    inc[11] = e.sb_retry;
    inc[12] = e.sb_give_up;
    inc[13] = e.axi_discard;
    inc[14] = ones(e.msg_tx_discard) + ones(e.msg_rx_discard);
    inc[15] = int'(e.stream_tx_discard) + int'(e.stream_rx_discard);
    inc[16] = e.sel_nak_sent;
    inc[17] = e.sel_nak_rcvd;
    inc[18] = e.retransmit;
    inc[19] = e.fallback;
    inc[20] = valid ? int'(unacked) : 0;
    for (int c = 0; c < 4; c++) begin
      inc[21+c] = e.msg_tx_discard[c];
      inc[25+c] = e.msg_rx_discard[c];
    end
    inc[29] = e.stream_tx_discard;
    inc[30] = e.stream_rx_discard;
    inc[31] = e.pm_entry;
    inc[32] = e.pm_exit;
    inc[33] = e.pm_refresh;
    inc[34] = e.pm_false_wake;
    inc[35] = e.pm_exit_fail;
    inc[36] = e.pm_tx_idle;
    inc[C_FEC_CORRECTED] = fec.corrected;
    inc[C_FEC_UNCORRECTABLE] = fec.uncorrectable;
    for (int p = 0; p < NUM_PHY_LANES; p++) inc[C_FEC_LANE+p] = fec.lane[p];
    for (int p = 0; p < NUM_PHY_LANES; p++) inc[C_FEC_LANE_HIGH+p] = 0;
    if (NUM_MODULES > 1) begin
      inc[C_FEC_CORRECTED] += fec_cnt_high.corrected;
      inc[C_FEC_UNCORRECTABLE] += fec_cnt_high.uncorrectable;
      for (int p = 0; p < NUM_PHY_LANES; p++) inc[C_FEC_LANE_HIGH+p] = fec_cnt_high.lane[p];
    end
    return inc;
  endfunction

  function automatic logic [NUM_IRQ-1:0] evt_irq_bits(csr_evt_t e);
    return {
      e.lane_fail,
      e.replay,
      e.sb_give_up,
      e.crc_err,
      e.train_fail,
      e.retrain,
      e.link_down,
      e.link_up
    };
  endfunction

  // ==========================================================================
  // Sideband stand-in
  // ==========================================================================

  logic        [31:0] partner_mem          [logic [14:0]];
  bit                 sb_fail_mode = 1'b0;
  bit                 sb_error_mode = 1'b0;
  bit                 sb_deaf_mode = 1'b0;
  int unsigned        sb_requests = 0;
  sb_rreq_t           last_rreq;

  initial begin
    rreq_ready   = 1'b0;
    rrsp_valid   = 1'b0;
    rrsp_payload = '0;
    rreq_fail    = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      rreq_ready = 1'b0;
      rrsp_valid = 1'b0;
      rreq_fail  = 1'b0;
      if (rst_n && rreq_valid && !sb_deaf_mode) begin
        sb_rreq_t req;
        int unsigned delay;
        req = sb_rreq_t'(rreq_payload);
        repeat ($urandom % 4) begin
          @(posedge clk);
          #1;
          if (!rst_n) break;
          if (!rreq_valid || rreq_payload !== sb_payload_t'(req))
            fail("remote request changed before ready");
        end
        if (!rst_n) continue;
        rreq_ready = 1'b1;
        @(posedge clk);
        #1;
        rreq_ready = 1'b0;
        last_rreq  = req;
        sb_requests++;
        delay = 3 + ($urandom % 40);
        repeat (delay) begin
          @(posedge clk);
          if (!rst_n) break;
        end
        #1;
        // A reset of the block also resets the sideband, which then drops
        // the request
        if (!rst_n) begin
        end else if (sb_fail_mode) begin
          rreq_fail = 1'b1;
        end else begin
          sb_rrsp_t rsp;
          rsp = '0;
          if (sb_error_mode) begin
            rsp.error = 1'b1;
          end else if (req.write) begin
            logic [31:0] old;
            old = partner_mem.exists(req.addr[14:0]) ? partner_mem[req.addr[14:0]] : 32'h0;
            partner_mem[req.addr[14:0]] = (old & ~strb_mask(req.strb)) |
                (req.wdata & strb_mask(req.strb));
          end else begin
            rsp.rdata = partner_mem.exists(req.addr[14:0]) ?
                partner_mem[req.addr[14:0]] : {17'h0, req.addr[14:0]} ^ 32'hA5A5_0000;
          end
          rrsp_payload = sb_payload_t'(rsp);
          rrsp_valid   = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Partner requests
  // ==========================================================================

  task automatic partner(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output sb_rrsp_t rsp, output int latency);
    sb_rreq_t req;
    req          = '0;
    req.write    = write;
    req.addr     = addr;
    req.wdata    = wdata;
    req.strb     = strb;
    rind_payload = sb_payload_t'(req);
    rind_valid   = 1'b1;
    latency      = 0;
    @(posedge clk);
    #1;
    rind_valid = 1'b0;
    latency    = 1;
    while (!rind_rsp_valid) begin
      @(posedge clk);
      #1;
      latency++;
      if (latency > 10) begin
        fail($sformatf("partner request to %h not answered", addr));
        break;
      end
    end
    rsp = sb_rrsp_t'(rind_rsp_payload);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic do_reset(int unsigned len);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (len) @(posedge clk);
    #1;
    checks++;
    if (pready !== 1'b0 || rreq_valid !== 1'b0 || rind_rsp_valid !== 1'b0 || irq !== 1'b0) begin
      fail("outputs active in reset");
    end
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic test_reset_values();
    foreach (regs[i]) check_read(i);
    check_cfg();
  endtask

  task automatic test_access();
    bit err;
    logic [31:0] got;
    // Random writes with strobes to every register
    repeat (4) begin
      foreach (regs[i]) begin
        logic [31:0] data;
        logic [ 3:0] strb;
        data = $urandom;
        strb = 4'($urandom);
        if (regs[i].addr == A_CTRL) data[1] = 1'b0;
        wr(regs[i].addr, data, strb, err);
        checks++;
        if (regs[i].access == K_RW) begin
          if (err) fail($sformatf("write of %s gave PSLVERR", regs[i].name));
          rw_value[regs[i].addr] = (rw_value[regs[i].addr] & ~(strb_mask(strb) & regs[i].mask)) |
              (data & strb_mask(strb) & regs[i].mask);
        end else if (regs[i].access == K_W1C) begin
          if (err) fail("write of IRQ_STATUS gave PSLVERR");
        end else begin
          if (!err) fail($sformatf("write of read-only %s gave no PSLVERR", regs[i].name));
        end
      end
      randomize_status();
      foreach (regs[i]) check_read(i);
      check_cfg();
    end

    // Unmapped, misaligned and gap addresses
    begin
      logic [15:0] bad[$];
      bad = '{
          16'h002C,
          16'h0050,
          16'h007C,
          16'h00FC,
          16'h00FE,
          16'h01D8,
          16'h01DC,
          16'h0192,
          16'h0206,
          16'h020A,
          16'h026C,
          16'h0290,
          16'h02FC,
          16'h03D8,
          16'h03FC,
          16'h0448,
          16'h0261,
          16'h7FFC,
          16'h0001,
          16'h0002,
          16'h0103,
          16'h0082
      };
      repeat (20) begin
        logic [15:0] a;
        a = 16'($urandom) & 16'h7FFF;
        if (find_reg(a) < 0) bad.push_back(a);
      end
      foreach (bad[i]) begin
        rd(bad[i], got, err);
        checks++;
        if (!err) fail($sformatf("read of unmapped %h gave no PSLVERR", bad[i]));
        if (got !== 32'h0) fail($sformatf("read of unmapped %h returned %h", bad[i], got));
        wr(bad[i], $urandom, 4'hF, err);
        if (!err) fail($sformatf("write of unmapped %h gave no PSLVERR", bad[i]));
      end
    end
    foreach (regs[i]) if (regs[i].access == K_RW) check_read(i);

    // Retrain request pulses once and reads as zero
    begin
      int unsigned seen;
      fork
        wr(A_CTRL, rw_value[A_CTRL] | 32'h2, 4'h1, err);
        begin
          seen = 0;
          repeat (6) begin
            @(posedge clk);
            #1;
            if (cfg.sw_retrain) seen++;
          end
        end
      join
      checks++;
      if (seen != 1) fail($sformatf("sw_retrain high for %0d cycles, expected 1", seen));
      check_read(find_reg(A_CTRL));
    end
  endtask

  // Sets a counter near the top by a force from the testbench, because a
  // real run to that value takes at least 2^26 cycles.
  logic [DUT_COUNTERS-1:0][31:0] preset_image;

  task automatic preset_counter(int unsigned i, logic [31:0] value);
    @(posedge clk);
    #1;
    preset_image    = u_dut.u_counters.cnt_r;
    preset_image[i] = value;
    force u_dut.u_counters.cnt_r = preset_image;
    @(posedge clk);
    #1;
    release u_dut.u_counters.cnt_r;
    cnt_model[i] = value;
  endtask

  task automatic check_all_rc();
    foreach (regs[i]) if (regs[i].access == K_RC) check_read(i);
  endtask

  task automatic idle_events(int unsigned cycles);
    @(posedge clk);
    #1;
    evt           = '0;
    unacked_valid = 1'b0;
    unacked_count = '0;
    move_done     = '0;
    move_fail     = '0;
    fec_cnt       = '0;
    fec_cnt_high  = '0;
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic test_counters();
    logic [31:0] got;
    bit err;
    for (int i = 0; i < NUM_COUNTERS; i++) rd(counter_addr(i), got, err);
    for (int l = 0; l < MAP_LANES; l++) rd(move_addr(l), got, err);
    evt_pulses  = '{default: 0};
    evt_reads   = '{default: 0};
    move_pulses = '{default: 0};
    fail_pulses = '{default: 0};
    move_reads  = '{default: 0};
    fail_reads  = '{default: 0};
    evt_random  = 1'b1;
    repeat (400) begin
      int unsigned i;
      i = $urandom % (NUM_COUNTERS + MAP_LANES);
      if (i < NUM_COUNTERS) begin
        rd(counter_addr(i), got, err);
        evt_reads[i] += got;
      end else begin
        rd(move_addr(i - NUM_COUNTERS), got, err);
        move_reads[i-NUM_COUNTERS] += got[15:0];
        fail_reads[i-NUM_COUNTERS] += got[31:16];
      end
      if (err) fail("counter read gave PSLVERR");
      repeat ($urandom % 5) @(posedge clk);
    end
    evt_random = 1'b0;
    idle_events(4);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      rd(counter_addr(i), got, err);
      evt_reads[i] += got;
      checks++;
      if (evt_reads[i] != evt_pulses[i])
        fail($sformatf(
             "%s read %0d in all, %0d events", counter_names[i], evt_reads[i], evt_pulses[i]));
      rd(counter_addr(i), got, err);
      if (got != 0) fail($sformatf("%s not cleared by its read", counter_names[i]));
    end
    for (int l = 0; l < MAP_LANES; l++) begin
      rd(move_addr(l), got, err);
      move_reads[l] += got[15:0];
      fail_reads[l] += got[31:16];
      checks++;
      if (move_reads[l] != move_pulses[l] || fail_reads[l] != fail_pulses[l])
        fail($sformatf(
             "LANE_MOVE%0d read %0d moves and %0d failures, %0d and %0d events",
             l,
             move_reads[l],
             fail_reads[l],
             move_pulses[l],
             fail_pulses[l]
             ));
      rd(move_addr(l), got, err);
      if (got != 0) fail($sformatf("LANE_MOVE%0d not cleared by its read", l));
    end
    clear_count_model();

    // Saturation: preset near the top, then more events than room
    preset_counter(C_NAK_SENT, 32'hFFFF_FFFD);
    repeat (5) begin
      @(posedge clk);
      #1;
      evt.nak_sent = 1'b1;
    end
    @(posedge clk);
    #1;
    evt.nak_sent = 1'b0;
    repeat (3) @(posedge clk);
    rd(counter_addr(C_NAK_SENT), got, err);
    checks++;
    if (got != 32'hFFFF_FFFF) fail($sformatf("NAK_SENT saturated at %h", got));
    rd(counter_addr(C_NAK_SENT), got, err);
    if (got != 0) fail("saturated counter not cleared by its read");
    clear_count_model();
  endtask

  // Several discard pulses in one cycle add up in the totals
  task automatic test_discards();
    logic [3:0] tx_sets[$] = '{4'hF, 4'h0, 4'h5, 4'hF, 4'h8, 4'h3};
    logic [3:0] rx_sets[$] = '{4'hF, 4'hA, 4'h0, 4'h1, 4'hF, 4'hC};
    check_all_rc();
    foreach (tx_sets[k]) begin
      @(posedge clk);
      #1;
      evt                   = '0;
      evt.msg_tx_discard    = tx_sets[k];
      evt.msg_rx_discard    = rx_sets[k];
      evt.stream_tx_discard = k[0];
      evt.stream_rx_discard = (k % 3 != 1);
    end
    idle_events(3);
    check_all_rc();

    // Random bursts, then the totals against the sum of their parts
    repeat (50) begin
      @(posedge clk);
      #1;
      evt                   = '0;
      evt.msg_tx_discard    = 4'($urandom);
      evt.msg_rx_discard    = 4'($urandom);
      evt.stream_tx_discard = $urandom;
      evt.stream_rx_discard = $urandom;
    end
    idle_events(3);
    begin
      logic [31:0] got;
      bit err;
      longint unsigned msg_parts;
      longint unsigned stream_parts;
      longint unsigned msg_total;
      longint unsigned stream_total;
      msg_parts = 0;
      for (int c = 0; c < 8; c++) begin
        rd(counter_addr(C_MSG_TX_DISCARD + c), got, err);
        msg_parts += got;
      end
      rd(counter_addr(C_STREAM_TX_DISCARD), got, err);
      stream_parts = got;
      rd(counter_addr(C_STREAM_RX_DISCARD), got, err);
      stream_parts += got;
      rd(counter_addr(C_MSG_DISCARD), got, err);
      msg_total = got;
      rd(counter_addr(C_STREAM_DISCARD), got, err);
      stream_total = got;
      checks++;
      if (msg_total != msg_parts || msg_total != cnt_model[C_MSG_DISCARD])
        fail($sformatf(
             "MSG_DISCARD %0d, parts %0d, model %0d", msg_total, msg_parts, cnt_model[C_MSG_DISCARD]
             ));
      if (stream_total != stream_parts || stream_total != cnt_model[C_STREAM_DISCARD])
        fail($sformatf("STREAM_DISCARD %0d, parts %0d", stream_total, stream_parts));
      clear_count_model();
    end
  endtask

  // UNACK_FLITS adds the count of every valid pulse and nothing else
  task automatic test_unacked();
    int unsigned counts[$] = '{64, 0, 1, 37, 64, 5};
    check_all_rc();
    foreach (counts[k]) begin
      @(posedge clk);
      #1;
      unacked_valid = 1'b1;
      unacked_count = 7'(counts[k]);
      @(posedge clk);
      #1;
      unacked_valid = 1'b0;
      unacked_count = 7'($urandom % 65);
      repeat (k % 3) @(posedge clk);
    end
    idle_events(3);
    checks++;
    if (cnt_model[C_UNACK_FLITS] != 171) fail("testbench sum of UNACK_FLITS is wrong");
    check_all_rc();

    // Back-to-back pulses
    @(posedge clk);
    #1;
    repeat (20) begin
      unacked_valid = 1'b1;
      unacked_count = 7'($urandom % 65);
      @(posedge clk);
      #1;
    end
    idle_events(3);
    check_all_rc();
  endtask

  // Fields of every lane, and both fields of one lane, count on their own
  task automatic test_lane_move();
    check_all_rc();
    for (int l = 0; l < NUM_LANES; l++) begin
      @(posedge clk);
      #1;
      move_done    = '0;
      move_fail    = '0;
      move_done[l] = 1'b1;
      @(posedge clk);
      #1;
      move_done    = '0;
      move_fail[l] = 1'b1;
      @(posedge clk);
      #1;
      move_fail = '0;
      repeat (2) @(posedge clk);
      #1;
      for (int k = 0; k < MAP_LANES; k++) check_read(find_reg(move_addr(k)));
    end
    repeat (200) begin
      @(posedge clk);
      #1;
      move_done = NUM_LANES'({$urandom, $urandom});
      move_fail = NUM_LANES'({$urandom & $urandom, $urandom & $urandom});
    end
    idle_events(3);
    check_all_rc();
  endtask

  // A 16-bit field saturates through a real run of pulses
  task automatic test_move_saturate();
    check_all_rc();
    @(posedge clk);
    #1;
    for (int n = 0; n < MOVE_MAX + 4; n++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        move_done[l] = (l % 3 == 0) || (l % 3 == 1 && n % 2 == 0);
        move_fail[l] = (l % 2 == 0) || (l == 5 && n < 100);
      end
      @(posedge clk);
      #1;
    end
    idle_events(3);
    check_all_rc();
    check_all_rc();
    repeat (3) begin
      move_done = '1;
      move_fail = NUM_LANES'({2{18'h2AAAA}});
      @(posedge clk);
      #1;
    end
    idle_events(3);
    check_all_rc();
  endtask

  // 32-bit saturation with several events per cycle
  task automatic test_saturate();
    check_all_rc();
    preset_counter(C_MSG_DISCARD, 32'hFFFF_FFF0);
    preset_counter(C_STREAM_DISCARD, 32'hFFFF_FFFE);
    preset_counter(C_UNACK_FLITS, 32'hFFFF_FFE0);
    preset_counter(C_MSG_TX_DISCARD + 2, 32'hFFFF_FFFE);
    preset_counter(C_FALLBACK, 32'hFFFF_FFFF);
    @(posedge clk);
    #1;
    evt.msg_tx_discard    = 4'hF;
    evt.msg_rx_discard    = 4'hF;
    evt.stream_tx_discard = 1'b1;
    evt.stream_rx_discard = 1'b1;
    evt.fallback          = 1'b1;
    unacked_valid         = 1'b1;
    unacked_count         = 7'd31;
    @(posedge clk);
    #1;
    evt.stream_rx_discard = 1'b0;
    unacked_count         = 7'd1;
    @(posedge clk);
    #1;
    evt.msg_tx_discard = 4'h4;
    evt.msg_rx_discard = 4'h0;
    unacked_count      = 7'd64;
    idle_events(3);
    checks++;
    if (cnt_model[C_MSG_DISCARD] != 64'hFFFF_FFF0 + 17)
      fail("testbench sum of MSG_DISCARD is wrong");
    check_all_rc();

    // Landing exactly on the top, and a read right after
    preset_counter(C_UNACK_FLITS, 32'hFFFF_FFBF);
    @(posedge clk);
    #1;
    unacked_valid = 1'b1;
    unacked_count = 7'd64;
    idle_events(3);
    check_all_rc();
  endtask

  // Events that reach a counter one cycle before, in, and after the cycle
  // of its clearing read
  task automatic test_read_collide();
    int unsigned targets[$] = '{C_MSG_DISCARD, C_UNACK_FLITS, C_SEL_NAK_RCVD, C_STREAM_DISCARD};
    check_all_rc();
    foreach (targets[t]) begin
      for (int offset = -1; offset <= 1; offset++) begin
        int unsigned i;
        int unsigned pre;
        int unsigned added;
        count_vec_t inc;
        logic [31:0] got;
        logic [31:0] next;
        bit err;
        i = targets[t];
        rd(counter_addr(i), got, err);
        cnt_model[i] = 0;
        pre = 0;
        repeat (1 + t) begin
          @(posedge clk);
          #1;
          evt.sel_nak_rcvd      = 1'b1;
          evt.msg_rx_discard    = 4'h3;
          evt.stream_tx_discard = 1'b1;
          unacked_valid         = 1'b1;
          unacked_count         = 7'd9;
          inc                   = evt_increments(evt, unacked_valid, unacked_count, fec_cnt);
          pre += inc[i];
        end
        idle_events(3);
        fork
          rd(counter_addr(i), got, err);
          begin
            repeat (1 + LOCAL_ARRIVAL + offset) @(posedge clk);
            #1;
            evt.sel_nak_rcvd      = 1'b1;
            evt.msg_tx_discard    = 4'hF;
            evt.msg_rx_discard    = 4'h1;
            evt.stream_tx_discard = 1'b1;
            evt.stream_rx_discard = 1'b1;
            unacked_valid         = 1'b1;
            unacked_count         = 7'd50;
            inc                   = evt_increments(evt, unacked_valid, unacked_count, fec_cnt);
            added                 = inc[i];
            @(posedge clk);
            #1;
            evt           = '0;
            unacked_valid = 1'b0;
          end
        join
        idle_events(3);
        rd(counter_addr(i), next, err);
        checks++;
        if (offset < 0) begin
          if (got != pre + added || next != 0)
            fail($sformatf(
                 "%s with events before its clear: %0d then %0d, expected %0d then 0",
                 counter_names[i],
                 got,
                 next,
                 pre + added
                 ));
        end else begin
          if (got != pre || next != added)
            fail($sformatf(
                 "%s with events %0d cycles into its clear: %0d then %0d, expected %0d then %0d",
                 counter_names[i],
                 offset,
                 got,
                 next,
                 pre,
                 added
                 ));
        end
        cnt_model[i] = 0;
      end
    end
    check_all_rc();

    // Same for one lane of LANE_MOVE, with a move and a failure together
    for (int offset = -1; offset <= 1; offset++) begin
      logic [31:0] got;
      logic [31:0] next;
      bit err;
      @(posedge clk);
      #1;
      move_done[11] = 1'b1;
      @(posedge clk);
      #1;
      move_done[11] = 1'b0;
      idle_events(3);
      fork
        rd(move_addr(11), got, err);
        begin
          repeat (1 + LOCAL_ARRIVAL + offset) @(posedge clk);
          #1;
          move_done[11] = 1'b1;
          move_fail[11] = 1'b1;
          @(posedge clk);
          #1;
          move_done = '0;
          move_fail = '0;
        end
      join
      idle_events(3);
      rd(move_addr(11), next, err);
      checks++;
      if (offset < 0 && (got != 32'h0001_0002 || next != 0))
        fail($sformatf("LANE_MOVE11 with events before its clear: %h then %h", got, next));
      if (offset >= 0 && (got != 32'h0000_0001 || next != 32'h0001_0001))
        fail($sformatf(
             "LANE_MOVE11 with events %0d cycles into its clear: %h then %h", offset, got, next));
      move_model[11] = 0;
      fail_model[11] = 0;
    end
    check_all_rc();
  endtask

  // CTRL.SEL_ENABLE reaches o_cfg in the cycle in which its write completes
  task automatic test_sel_enable();
    bit err;
    sb_rrsp_t rsp;
    int latency;
    checks++;
    if (cfg.sel_enable !== 1'b1) fail("o_cfg.sel_enable not set after reset");
    for (int k = 0; k < 4; k++) begin
      logic [31:0] value;
      logic [3:0] strb;
      bit expect_sel;
      value = rw_value[A_CTRL] ^ 32'h0000_0100;
      strb = (k == 2) ? 4'h1 : 4'h3;
      expect_sel = (strb[1]) ? value[8] : rw_value[A_CTRL][8];
      fork
        wr(A_CTRL, value, strb, err);
        begin
          bit done;
          done = 1'b0;
          while (!done) begin
            @(posedge clk);
            #1;
            checks++;
            if (pready) begin
              if (cfg.sel_enable !== expect_sel)
                fail("o_cfg.sel_enable not updated as the write completed");
              done = 1'b1;
            end else if (cfg.sel_enable !== rw_value[A_CTRL][8]) begin
              fail("o_cfg.sel_enable changed before the write completed");
            end
          end
        end
      join
      rw_value[A_CTRL] = (rw_value[A_CTRL] & ~(strb_mask(strb) & 32'h0000_01F1)) |
          (value & strb_mask(strb) & 32'h0000_01F1);
      check_read(find_reg(A_CTRL));
      check_cfg();
    end

    // Through a partner write
    partner(1'b1, A_CTRL, rw_value[A_CTRL] & ~32'h100, 4'h2, rsp, latency);
    rw_value[A_CTRL] = rw_value[A_CTRL] & ~32'h100;
    checks++;
    if (rsp.error) fail("partner write of CTRL refused");
    check_cfg();
    partner(1'b1, A_CTRL, 32'h100, 4'h2, rsp, latency);
    rw_value[A_CTRL] = rw_value[A_CTRL] | 32'h100;
    check_cfg();
    check_read(find_reg(A_CTRL));
  endtask

  // Partner requests and the local window on the new registers
  task automatic test_remote_new();
    logic [31:0] got;
    bit err;
    int waits;
    sb_rrsp_t rsp;
    int latency;
    logic [15:0] targets[$];

    repeat (3) begin
      @(posedge clk);
      #1;
      evt.sel_nak_rcvd   = 1'b1;
      evt.msg_rx_discard = 4'h6;
      unacked_valid      = 1'b1;
      unacked_count      = 7'd45;
      move_done[7]       = 1'b1;
      move_fail[17]      = 1'b1;
    end
    idle_events(3);
    targets = '{
        counter_addr(C_SEL_NAK_RCVD),
        counter_addr(C_UNACK_FLITS),
        counter_addr(C_MSG_RX_DISCARD + 2),
        counter_addr(C_MSG_DISCARD),
        move_addr(7),
        move_addr(17)
    };
    foreach (targets[k]) begin
      logic [31:0] exp;
      partner(1'b0, targets[k], 32'h0, 4'h0, rsp, latency);
      exp = expect_read(find_reg(targets[k]));
      checks++;
      if (exp == 0) fail("remote test drove no event into a target register");
      if (rsp.error || rsp.rdata !== exp)
        fail($sformatf(
             "partner read of %h: %h error %0d, expected %h", targets[k], rsp.rdata, rsp.error, exp
             ));
      check_read(find_reg(targets[k]));
      partner(1'b1, targets[k], 32'h0, 4'hF, rsp, latency);
      if (!rsp.error) fail($sformatf("partner write of %h not refused", targets[k]));
    end

    // LINK_STATUS.SEL_MODE as the partner sees it
    for (int k = 0; k < 2; k++) begin
      sel_mode = k[0];
      partner(1'b0, A_LINK_STATUS, 32'h0, 4'h0, rsp, latency);
      checks++;
      if (rsp.error || rsp.rdata !== status_value(A_LINK_STATUS))
        fail($sformatf("partner read of LINK_STATUS: %h", rsp.rdata));
    end
    partner(1'b0, 16'h00FC, 32'h0, 4'h0, rsp, latency);
    if (!rsp.error) fail("partner read of 0x00FC not refused");
    partner(1'b0, 16'h01D8, 32'h0, 4'h0, rsp, latency);
    if (!rsp.error) fail("partner read of 0x01D8 not refused");

    // Local accesses to the new offsets through the partner window
    apb(1'b0, 16'h8000 | move_addr(17), 32'h0, 4'h0, got, err, waits);
    checks++;
    if (err || last_rreq.addr !== move_addr(17) || last_rreq.write !== 1'b0)
      fail("window read of LANE_MOVE17 not sent as a partner read");
    apb(1'b0, 16'h8000 | counter_addr(C_STREAM_RX_DISCARD), 32'h0, 4'h0, got, err, waits);
    if (err || last_rreq.addr !== counter_addr(C_STREAM_RX_DISCARD))
      fail("window read of STREAM_RX_DISCARD not sent as a partner read");
    check_all_rc();
  endtask

  task automatic test_irq();
    logic [31:0] got;
    bit err;
    evt = '0;
    repeat (3) @(posedge clk);
    wr(A_IRQ_STATUS, IRQ_ALL, 4'h1, err);
    wr(A_IRQ_ENABLE, 32'h0, 4'hF, err);
    for (int b = 0; b < NUM_IRQ; b++) begin
      csr_evt_t e;
      e = '0;
      // One event of this source only
      @(posedge clk);
      #1;
      unique case (b)
        0:       evt.link_up = 1'b1;
        1:       evt.link_down = 1'b1;
        2:       evt.retrain = 1'b1;
        3:       evt.train_fail = 1'b1;
        4:       evt.crc_err = 1'b1;
        5:       evt.sb_give_up = 1'b1;
        6:       evt.replay = 1'b1;
        default: evt.lane_fail = 1'b1;
      endcase
      @(posedge clk);
      #1;
      evt = '0;
      repeat (3) @(posedge clk);
      #1;
      checks++;
      if (irq) fail($sformatf("o_irq high with interrupts disabled (bit %0d)", b));
      rd(A_IRQ_STATUS, got, err);
      if (got !== 32'(1 << b)) fail($sformatf("IRQ_STATUS %h after event %0d", got, b));
      wr(A_IRQ_ENABLE, 32'(1 << b), 4'h1, err);
      repeat (2) @(posedge clk);
      #1;
      if (!irq) fail($sformatf("o_irq low with bit %0d set and enabled", b));
      wr(A_IRQ_ENABLE, 32'(1 << ((b + 1) % NUM_IRQ)), 4'h1, err);
      repeat (2) @(posedge clk);
      #1;
      if (irq) fail($sformatf("o_irq high with bit %0d set but disabled", b));
      wr(A_IRQ_STATUS, 32'h0, 4'hF, err);
      rd(A_IRQ_STATUS, got, err);
      if (got !== 32'(1 << b)) fail("IRQ_STATUS changed by writing zero");
      wr(A_IRQ_STATUS, 32'(1 << b), 4'hE, err);
      rd(A_IRQ_STATUS, got, err);
      if (got !== 32'(1 << b)) fail("IRQ_STATUS cleared without its byte strobe");
      wr(A_IRQ_STATUS, 32'(1 << b), 4'h1, err);
      rd(A_IRQ_STATUS, got, err);
      if (got !== 32'h0) fail($sformatf("IRQ_STATUS %h after write one to clear", got));
      wr(A_IRQ_ENABLE, 32'h0, 4'hF, err);
    end

    // An event pulse in the cycle in which the clearing write reaches the
    // register file takes effect in the same cycle as the clear and wins
    fork
      wr(A_IRQ_STATUS, 32'h10, 4'h1, err);
      begin
        repeat (1 + LOCAL_ARRIVAL) @(posedge clk);
        #1;
        evt.crc_err = 1'b1;
        @(posedge clk);
        #1;
        evt.crc_err = 1'b0;
      end
    join
    rd(A_IRQ_STATUS, got, err);
    checks++;
    if (got[4] !== 1'b1) fail("event in the clearing cycle was lost");
    repeat (3) @(posedge clk);
    wr(A_IRQ_STATUS, IRQ_ALL, 4'h1, err);
    rd(A_IRQ_STATUS, got, err);
    if (got !== 32'h0) fail("IRQ_STATUS not cleared");
    rw_value[A_IRQ_ENABLE] = 32'h0;
  endtask

  task automatic test_remote();
    logic [31:0] got;
    bit err;
    int waits;
    sb_rrsp_t rsp;
    int latency;

    // Local accesses through the partner window
    repeat (20) begin
      logic [15:0] a;
      logic [31:0] d;
      logic [ 3:0] s;
      a = 16'h8000 | (16'($urandom) & 16'h7FFC);
      d = $urandom;
      s = 4'($urandom);
      apb(1'b1, a, d, s, got, err, waits);
      checks++;
      if (err) fail($sformatf("remote write %h gave PSLVERR", a));
      if (last_rreq.write !== 1'b1 || last_rreq.addr !== {1'b0, a[14:0]} || last_rreq.wdata !== d || last_rreq.strb !== s) begin
        fail($sformatf(
             "remote write %h carried addr %h data %h strobes %h",
             a,
             last_rreq.addr,
             last_rreq.wdata,
             last_rreq.strb
             ));
      end
      apb(1'b0, a, 32'h0, 4'h0, got, err, waits);
      if (err) fail($sformatf("remote read %h gave PSLVERR", a));
      if (last_rreq.write !== 1'b0 || last_rreq.addr !== {1'b0, a[14:0]})
        fail("remote read carried wrong fields");
      if (got !== partner_mem[a[14:0]])
        fail($sformatf("remote read %h: %h, expected %h", a, got, partner_mem[a[14:0]]));
      if (waits < 4) fail($sformatf("remote read finished in %0d wait states", waits));
    end

    // The partner answers with an error, then the sideband gives up
    sb_error_mode = 1'b1;
    apb(1'b0, 16'h8004, 32'h0, 4'h0, got, err, waits);
    checks++;
    if (!err || got !== 32'h0) fail("remote error response gave no PSLVERR");
    sb_error_mode = 1'b0;
    sb_fail_mode  = 1'b1;
    apb(1'b1, 16'h8008, 32'h1, 4'hF, got, err, waits);
    if (!err) fail("remote request that the sideband gave up on gave no PSLVERR");
    apb(1'b0, 16'h8008, 32'h0, 4'h0, got, err, waits);
    if (!err) fail("failed remote read gave no PSLVERR");
    sb_fail_mode = 1'b0;

    // A sideband that never takes the request, with a short timeout
    wr(16'h0014, 32'h0008_0040, 4'hF, err);
    rw_value[16'h0014] = 32'h0008_0040;
    sb_deaf_mode = 1'b1;
    apb(1'b0, 16'h8000, 32'h0, 4'h0, got, err, waits);
    checks++;
    if (!err) fail("remote access never taken by the sideband gave no PSLVERR");
    if (waits < 64 || waits > 70)
      fail($sformatf("untaken remote access ended after %0d wait states, timeout 64", waits));
    sb_deaf_mode = 1'b0;
    wr(16'h0014, 32'h0008_1000, 4'hF, err);
    rw_value[16'h0014] = 32'h0008_1000;
    apb(1'b0, 16'h8000, 32'h0, 4'h0, got, err, waits);
    if (err) fail("remote access after a failure gave PSLVERR");
    apb(1'b0, 16'h8002, 32'h0, 4'h0, got, err, waits);
    if (!err) fail("misaligned remote access gave no PSLVERR");

    // Partner requests into the local registers
    foreach (regs[i]) begin
      logic [31:0] exp;
      if (regs[i].access == K_RC) continue;
      partner(1'b0, regs[i].addr, 32'h0, 4'h0, rsp, latency);
      exp = expect_read(i);
      checks++;
      if (latency > 3) fail($sformatf("partner read answered after %0d cycles", latency));
      if (rsp.error || rsp.rdata !== exp)
        fail(
            $sformatf(
            "partner read of %s: %h error %0d, expected %h", regs[i].name, rsp.rdata, rsp.error, exp
            ));
    end
    partner(1'b1, A_EYE_CFG, 32'h0000_0013, 4'hF, rsp, latency);
    rw_value[A_EYE_CFG] = 32'h13;
    if (rsp.error) fail("partner write gave an error");
    check_read(find_reg(A_EYE_CFG));
    partner(1'b0, 16'h8000, 32'h0, 4'h0, rsp, latency);
    checks++;
    if (!rsp.error) fail("partner request into the partner window not refused");
    partner(1'b0, 16'h026C, 32'h0, 4'h0, rsp, latency);
    if (!rsp.error) fail("partner read of an unmapped address not refused");
    partner(1'b1, 16'h0000, 32'h1, 4'hF, rsp, latency);
    if (!rsp.error) fail("partner write of a read-only register not refused");
  endtask

  // A local access and a partner request reaching the register file in one
  // cycle: local first
  task automatic test_collide();
    logic [31:0] got;
    bit err;
    int waits;
    sb_rrsp_t rsp;
    int latency;
    repeat (8) begin
      logic [31:0] a;
      logic [31:0] b;
      int unsigned offset;
      a = 32'($urandom % 128);
      b = 32'($urandom % 128);
      offset = $urandom % 3;
      // offset 0: same cycle, 1: partner one cycle earlier, 2: partner one cycle later
      fork
        begin
          if (offset == 1) begin
            @(posedge clk);
            #1;
          end
          apb(1'b1, A_EYE_CFG, a, 4'hF, got, err, waits);
        end
        begin
          repeat (1 + LOCAL_ARRIVAL) @(posedge clk);
          #1;
          if (offset == 2) begin
            @(posedge clk);
            #1;
          end
          partner(1'b1, A_EYE_CFG, b, 4'hF, rsp, latency);
        end
      join
      rw_value[A_EYE_CFG] = (offset == 1) ? a : b;
      checks++;
      if (waits != LOCAL_WAITS)
        fail($sformatf("local write took %0d wait states beside a partner request", waits));
      if (latency > 3)
        fail($sformatf("partner write answered after %0d cycles in a collision", latency));
      check_read(find_reg(A_EYE_CFG));
    end

    // A partner read meeting a local write sees the local value
    fork
      apb(1'b1, A_EYE_CFG, 32'h55, 4'hF, got, err, waits);
      begin
        repeat (1 + LOCAL_ARRIVAL) @(posedge clk);
        #1;
        partner(1'b0, A_EYE_CFG, 32'h0, 4'h0, rsp, latency);
      end
    join
    rw_value[A_EYE_CFG] = 32'h55;
    checks++;
    if (rsp.rdata !== 32'h55)
      fail($sformatf("partner read in the same cycle as a local write saw %h", rsp.rdata));

    // A partner request while a local access waits on the sideband
    fork
      apb(1'b0, 16'h8010, 32'h0, 4'h0, got, err, waits);
      begin
        repeat (5) @(posedge clk);
        #1;
        partner(1'b0, A_EYE_CFG, 32'h0, 4'h0, rsp, latency);
      end
    join
    checks++;
    if (latency > 3 || rsp.rdata !== 32'h55)
      fail("partner request blocked by a pending remote access");
  endtask

  // Reset while a remote access is pending, then an access at once
  task automatic test_reset_mid();
    logic [31:0] got;
    bit err;
    int waits;
    wr(A_EYE_CFG, 32'h77, 4'hF, err);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'h8020;
    pstrb   = 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    checks++;
    if (pready !== 1'b0 || rreq_valid !== 1'b0) fail("access still active in reset");
    rst_n = 1'b1;
    model_reset();
    // Setup phase in the first cycle after reset
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = A_EYE_CFG;
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits   = 0;
    while (!pready && waits < 10) begin
      @(posedge clk);
      #1;
      waits++;
    end
    checks++;
    if (prdata !== 32'h8 || pslverr)
      fail($sformatf("first read after reset: %h, expected the reset value 8", prdata));
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    test_reset_values();
  endtask

  // An access presented while the unit is in reset, held by the master,
  // completes LOCAL_WAITS + 1 edges after the first edge out of reset and is
  // then executed. An access whose setup phase is sampled at that first edge
  // completes at the same edge.
  task automatic first_access(input bit write, input logic [31:0] wdata, input bit in_reset,
                              output logic [31:0] rdata, output bit err);
    int unsigned edges;
    int unsigned done_edge;
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    if (in_reset) begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = A_EYE_CFG;
      pwdata  = wdata;
      pstrb   = write ? 4'hF : 4'h0;
    end
    repeat (2) @(posedge clk);
    #1;
    if (in_reset) penable = 1'b1;
    repeat (14) begin
      @(posedge clk);
      #1;
      checks++;
      if (pready !== 1'b0) fail("PREADY high in reset");
    end
    rst_n = 1'b1;
    model_reset();
    if (!in_reset) begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = A_EYE_CFG;
      pwdata  = wdata;
      pstrb   = write ? 4'hF : 4'h0;
    end

    // Edge 1 below is the first edge that samples the reset high
    edges     = 0;
    done_edge = 0;
    while (done_edge == 0 && edges < 20) begin
      if (pready === 1'b1) done_edge = edges + 1;
      rdata = prdata;
      err   = pslverr;
      @(posedge clk);
      #1;
      edges++;
      if (!in_reset && edges == 1) penable = 1'b1;
    end
    psel    = 1'b0;
    penable = 1'b0;
    checks++;
    if (done_edge != LOCAL_WAITS + 2) begin
      fail($sformatf(
           "first access after reset completed at edge %0d after reset, expected %0d",
           done_edge,
           LOCAL_WAITS + 2
           ));
    end
  endtask

  task automatic test_first_access();
    logic [31:0] got;
    bit err;

    // Read held through reset sees the reset value
    wr(A_EYE_CFG, 32'h33, 4'hF, err);
    first_access(1'b0, 32'h0, 1'b1, got, err);
    checks++;
    if (got !== 32'h8 || err)
      fail($sformatf("read held through reset: %h error %0d, expected 8", got, err));

    // Write held through reset takes effect
    first_access(1'b1, 32'h44, 1'b1, got, err);
    rw_value[A_EYE_CFG] = 32'h44;
    checks++;
    if (err) fail("write held through reset gave PSLVERR");
    check_read(find_reg(A_EYE_CFG));

    // Setup phase sampled at the first edge out of reset
    first_access(1'b0, 32'h0, 1'b0, got, err);
    checks++;
    if (got !== 32'h8 || err)
      fail($sformatf("read set up at reset release: %h error %0d, expected 8", got, err));
    test_reset_values();
  endtask

  // The master is reset with the unit and may abandon an access at random at
  // the two edges before the unit reset. Nothing it does there may be flagged.
  task automatic test_abandon();
    logic [31:0] got;
    bit err;
    repeat (40) begin
      @(posedge clk);
      #1;
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = $urandom;
      paddr   = ($urandom % 2) ? 16'h8000 | (16'($urandom) & 16'h7FFC) : A_EYE_CFG;
      pwdata  = $urandom;
      pstrb   = 4'hF;
      @(posedge clk);
      #1;
      penable = 1'b1;
      repeat ($urandom % 6) begin
        @(posedge clk);
        #1;
      end
      repeat (1 + $urandom % 2) begin
        psel    = $urandom;
        penable = $urandom;
        pwrite  = $urandom;
        paddr   = $urandom;
        @(posedge clk);
        #1;
      end
      rst_n   = 1'b0;
      psel    = 1'b0;
      penable = 1'b0;
      repeat (4) @(posedge clk);
      #1;
      checks++;
      if (pready !== 1'b0) fail("PREADY high in reset");
      rst_n = 1'b1;
      model_reset();
    end
    rd(A_EYE_CFG, got, err);
    checks++;
    if (got !== 32'h8 || err)
      fail($sformatf("read after abandoned accesses: %h error %0d", got, err));
  endtask

  // ==========================================================================
  // Low-power idle registers
  // ==========================================================================

  // Counts the cycles of o_cfg.pm_sw_exit around one access, and whether one
  // of them was the cycle in which the access completed
  int unsigned exit_pulses;
  bit          exit_at_ready;

  task automatic watch_exit(input int unsigned cycles);
    exit_pulses   = 0;
    exit_at_ready = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (cfg.pm_sw_exit) begin
        exit_pulses++;
        if (pready) exit_at_ready = 1'b1;
      end
    end
  endtask

  task automatic write_pm_ctrl(input logic [31:0] data, input logic [3:0] strb,
                               input int unsigned pulses);
    bit err;
    fork
      wr(A_PM_CTRL, data, strb, err);
      watch_exit(8);
    join
    rw_value[A_PM_CTRL] = (rw_value[A_PM_CTRL] & ~(strb_mask(strb) & PM_CTRL_MASK)) |
        (data & strb_mask(strb) & PM_CTRL_MASK);
    checks++;
    if (err) fail("write of PM_CTRL gave PSLVERR");
    if (exit_pulses != pulses)
      fail($sformatf(
           "PM_CTRL write %h strobes %h: %0d exit pulses, expected %0d",
           data,
           strb,
           exit_pulses,
           pulses
           ));
    if (pulses != 0 && !exit_at_ready)
      fail("exit pulse not in the cycle in which the write completed");
    check_read(find_reg(A_PM_CTRL));
    check_cfg();
  endtask

  task automatic test_pm_regs();
    logic [15:0] pm_regs[3] = '{A_PM_CTRL, A_PM_ENTRY, A_PM_TIMERS};
    logic [31:0] got;
    bit err;

    // Reset values and the configuration they give
    do_reset(4);
    foreach (pm_regs[k]) check_read(find_reg(pm_regs[k]));
    checks++;
    if (cfg.pm_enable !== 1'b1 || cfg.pm_exit_blocks !== 4'd5 || cfg.pm_entry_time !== 16'd256
        || cfg.pm_refresh !== 16'd6144 || cfg.pm_stay !== 16'd1536 || cfg.pm_sw_exit !== 1'b0)
      fail("idle configuration after reset differs from the defaults");
    check_cfg();

    // Write masks, byte by byte, from all zeros and from all ones
    foreach (pm_regs[k]) begin
      int idx;
      logic [31:0] ones;
      idx  = find_reg(pm_regs[k]);
      // Bit 8 of PM_CTRL is the exit request, written separately below
      ones = (pm_regs[k] == A_PM_CTRL) ? ~PM_CTRL_EXIT : 32'hFFFF_FFFF;
      for (int b = 0; b < 4; b++) begin
        logic [3:0] strb;
        strb = 4'(1 << b);
        wr(pm_regs[k], 32'h0, 4'hF, err);
        rw_value[pm_regs[k]] = 32'h0;
        wr(pm_regs[k], ones, strb, err);
        rw_value[pm_regs[k]] = strb_mask(strb) & regs[idx].mask;
        checks++;
        if (err) fail($sformatf("write of %s gave PSLVERR", regs[idx].name));
        check_read(idx);
        wr(pm_regs[k], ones, 4'hF, err);
        wr(pm_regs[k], 32'h0, strb, err);
        rw_value[pm_regs[k]] = ~strb_mask(strb) & regs[idx].mask;
        check_read(idx);
        check_cfg();
      end
    end

    // Every exit length reads back as written, and the least is 4 in use
    for (int v = 0; v < 16; v++) begin
      logic [31:0] value;
      value = 32'(v << 4) | 32'(v % 2);
      fork
        wr(A_PM_CTRL, value, 4'h1, err);
        begin
          bit done;
          done = 1'b0;
          while (!done) begin
            @(posedge clk);
            #1;
            checks++;
            if (pready) begin
              if (cfg.pm_exit_blocks !== exit_blocks_used(4'(v)))
                fail(
                    $sformatf(
                    "EXIT_BLOCKS %0d gives %0d in use as the write completes", v, cfg.pm_exit_blocks
                    ));
              done = 1'b1;
            end else if (cfg.pm_exit_blocks !== exit_blocks_used(rw_value[A_PM_CTRL][7:4])) begin
              fail("o_cfg.pm_exit_blocks changed before the write completed");
            end
          end
        end
      join
      rw_value[A_PM_CTRL] = value;
      check_read(find_reg(A_PM_CTRL));
      checks++;
      if (cfg.pm_exit_blocks !== exit_blocks_used(4'(v)))
        fail($sformatf("EXIT_BLOCKS %0d gives %0d in use", v, cfg.pm_exit_blocks));
      check_cfg();
    end

    // The exit request pulses once, reads as zero and leaves the fields
    write_pm_ctrl(32'h0000_0051, 4'hF, 0);
    write_pm_ctrl(PM_CTRL_EXIT, 4'h2, 1);
    write_pm_ctrl(PM_CTRL_EXIT | 32'h0000_00E0, 4'h1, 0);
    write_pm_ctrl(32'h0000_0000, 4'h2, 0);
    write_pm_ctrl(PM_CTRL_EXIT | 32'h0000_0030, 4'hF, 1);
    write_pm_ctrl(32'hFFFF_FFFF, 4'hF, 1);
    write_pm_ctrl(32'hFFFF_FEFF, 4'hF, 0);

    // Status fields from the inputs, and RETRAIN_CAUSE 9
    repeat (24) begin
      randomize_status();
      check_read(find_reg(A_PM_STATUS));
    end
    pm_tx_state     = PM_TX_STAY;
    pm_rx_state     = PM_RX_FRAME;
    pm_exit_cause   = PX_SOFTWARE;
    partner_support = 1'b1;
    partner_blocks  = 4'd15;
    own_hold        = 1'b0;
    partner_hold    = 1'b0;
    hold_urgent     = 1'b0;
    rd(A_PM_STATUS, got, err);
    checks++;
    if (err || got !== 32'h000F_1634) fail($sformatf("PM_STATUS %h, expected 000F1634", got));
    pm_exit_cause = PX_HOLD;
    own_hold      = 1'b1;
    rd(A_PM_STATUS, got, err);
    checks++;
    if (err || got !== 32'h001F_1734) fail($sformatf("PM_STATUS %h, expected 001F1734", got));
    own_hold     = 1'b0;
    partner_hold = 1'b1;
    rd(A_PM_STATUS, got, err);
    checks++;
    if (err || got !== 32'h002F_1734) fail($sformatf("PM_STATUS %h, expected 002F1734", got));
    partner_hold = 1'b0;
    own_hold     = 1'b1;
    hold_urgent  = 1'b1;
    rd(A_PM_STATUS, got, err);
    checks++;
    if (err || got !== 32'h005F_1734) fail($sformatf("PM_STATUS %h, expected 005F1734", got));
    wr(A_PM_STATUS, 32'hFFFF_FFFF, 4'hF, err);
    if (!err) fail("write of PM_STATUS gave no PSLVERR");
    retrain_cause = RC_IDLE_EXIT;
    rd(A_LINK_STATUS, got, err);
    checks++;
    if (err || got[11:8] !== 4'd9)
      fail($sformatf("LINK_STATUS.RETRAIN_CAUSE %0d for a failed exit, expected 9", got[11:8]));
    check_read(find_reg(A_LINK_STATUS));
  endtask

  // Reads of one counter until it reads zero twice, adding up its value
  task automatic drain_counter(input int unsigned i, output longint unsigned total);
    logic [31:0] got;
    bit err;
    total = 0;
    repeat (2) begin
      rd(counter_addr(i), got, err);
      total += got;
      if (err) fail($sformatf("read of %s gave PSLVERR", counter_names[i]));
    end
  endtask

  // Holds a set of events for a number of cycles, then lets the counters
  // settle
  task automatic hold_events(input csr_evt_t events, input int unsigned cycles);
    @(posedge clk);
    #1;
    evt = events;
    repeat (cycles) @(posedge clk);
    #1;
    evt = '0;
    idle_events(3);
  endtask

  task automatic test_pm_counters();
    logic     [31:0] got;
    bit              err;
    csr_evt_t        events;
    check_all_rc();

    // Each event reaches its own counter only
    for (int i = C_PM_ENTRIES; i < NUM_BASE_COUNTERS; i++) begin
      int unsigned pulses;
      pulses = 3 + i - C_PM_ENTRIES;
      for (int n = 0; n < pulses; n++) begin
        @(posedge clk);
        #1;
        evt = '0;
        unique case (i)
          31: evt.pm_entry = 1'b1;
          32: evt.pm_exit = 1'b1;
          33: evt.pm_refresh = 1'b1;
          34: evt.pm_false_wake = 1'b1;
          35: evt.pm_exit_fail = 1'b1;
          default: evt.pm_tx_idle = 1'b1;
        endcase
        if (n % 2 == 0) begin
          @(posedge clk);
          #1;
          evt = '0;
        end
      end
      idle_events(3);
      for (int k = C_PM_ENTRIES; k < NUM_BASE_COUNTERS; k++) begin
        rd(counter_addr(k), got, err);
        checks++;
        if (err || got !== ((k == i) ? pulses : 0))
          fail(
              $sformatf(
              "%s reads %0d after %0d events of %s", counter_names[k], got, pulses, counter_names[i]
              ));
        rd(counter_addr(k), got, err);
        if (got !== 0) fail($sformatf("%s not cleared by its read", counter_names[k]));
      end
      clear_count_model();
    end
    check_all_rc();

    // Idle cycles in a run, every event together, then at random
    events            = '0;
    events.pm_tx_idle = 1'b1;
    hold_events(events, 1000);
    rd(counter_addr(C_PM_TX_IDLE_CYCLES), got, err);
    checks++;
    if (got !== 32'd1000) fail($sformatf("PM_TX_IDLE_CYCLES %0d after 1000 idle cycles", got));
    cnt_model[C_PM_TX_IDLE_CYCLES] = 0;
    events.pm_entry                = 1'b1;
    events.pm_exit                 = 1'b1;
    events.pm_refresh              = 1'b1;
    events.pm_false_wake           = 1'b1;
    events.pm_exit_fail            = 1'b1;
    events.pm_tx_idle              = 1'b1;
    hold_events(events, 50);
    for (int i = C_PM_ENTRIES; i < NUM_BASE_COUNTERS; i++) begin
      checks++;
      if (cnt_model[i] != 50) fail("testbench count of simultaneous events is wrong");
    end
    check_all_rc();
    repeat (300) begin
      @(posedge clk);
      #1;
      evt.pm_entry      = $urandom;
      evt.pm_exit       = $urandom;
      evt.pm_refresh    = $urandom;
      evt.pm_false_wake = $urandom;
      evt.pm_exit_fail  = $urandom;
      evt.pm_tx_idle    = ($urandom % 4 != 0);
    end
    idle_events(3);
    check_all_rc();

    // Reads while the lanes stay idle lose no cycle
    begin
      longint unsigned total;
      longint unsigned rest;
      evt_pulses[C_PM_TX_IDLE_CYCLES] = 0;
      total = 0;
      @(posedge clk);
      #1;
      evt.pm_tx_idle = 1'b1;
      repeat (12) begin
        rd(counter_addr(C_PM_TX_IDLE_CYCLES), got, err);
        total += got;
        repeat ($urandom % 7) @(posedge clk);
      end
      #1;
      evt = '0;
      idle_events(3);
      drain_counter(C_PM_TX_IDLE_CYCLES, rest);
      total += rest;
      checks++;
      if (total != evt_pulses[C_PM_TX_IDLE_CYCLES])
        fail($sformatf(
             "PM_TX_IDLE_CYCLES read %0d in all over %0d idle cycles",
             total,
             evt_pulses[C_PM_TX_IDLE_CYCLES]
             ));
      cnt_model[C_PM_TX_IDLE_CYCLES] = 0;
    end

    // Saturation of the idle cycle count and of an event counter
    preset_counter(C_PM_TX_IDLE_CYCLES, 32'hFFFF_FFF0);
    preset_counter(C_PM_ENTRIES, 32'hFFFF_FFFF);
    events            = '0;
    events.pm_tx_idle = 1'b1;
    events.pm_entry   = 1'b1;
    hold_events(events, 40);
    rd(counter_addr(C_PM_TX_IDLE_CYCLES), got, err);
    checks++;
    if (got !== 32'hFFFF_FFFF) fail($sformatf("PM_TX_IDLE_CYCLES saturated at %h", got));
    rd(counter_addr(C_PM_ENTRIES), got, err);
    if (got !== 32'hFFFF_FFFF) fail($sformatf("PM_ENTRIES saturated at %h", got));
    rd(counter_addr(C_PM_TX_IDLE_CYCLES), got, err);
    if (got !== 32'h0) fail("saturated PM_TX_IDLE_CYCLES not cleared by its read");
    events.pm_entry = 1'b0;
    hold_events(events, 3);
    rd(counter_addr(C_PM_TX_IDLE_CYCLES), got, err);
    if (got !== 32'd3) fail($sformatf("PM_TX_IDLE_CYCLES %0d after saturation and 3 cycles", got));
    clear_count_model();
    check_all_rc();
  endtask

  // The idle registers through the sideband, both ways
  task automatic test_pm_remote();
    logic [31:0] got;
    bit err;
    int waits;
    sb_rrsp_t rsp;
    int latency;

    // Partner writes take effect as local ones
    partner(1'b1, A_PM_CTRL, 32'h0000_0010, 4'hF, rsp, latency);
    rw_value[A_PM_CTRL] = 32'h0000_0010;
    checks++;
    if (rsp.error) fail("partner write of PM_CTRL refused");
    check_cfg();
    partner(1'b1, A_PM_ENTRY, 32'hABCD_1234, 4'h3, rsp, latency);
    rw_value[A_PM_ENTRY] = 32'h0000_1234;
    partner(1'b1, A_PM_TIMERS, 32'h1357_9BDF, 4'hC, rsp, latency);
    rw_value[A_PM_TIMERS] = (rw_value[A_PM_TIMERS] & 32'h0000_FFFF) | 32'h1357_0000;
    foreach (regs[i]) begin
      if (regs[i].addr >= A_PM_CTRL && regs[i].access != K_RC) begin
        randomize_status();
        partner(1'b0, regs[i].addr, 32'h0, 4'h0, rsp, latency);
        checks++;
        if (rsp.error || rsp.rdata !== expect_read(i))
          fail($sformatf("partner read of %s: %h error %0d", regs[i].name, rsp.rdata, rsp.error));
        check_read(i);
      end
    end
    check_cfg();

    // A partner exit request pulses once
    fork
      partner(1'b1, A_PM_CTRL, PM_CTRL_EXIT, 4'h2, rsp, latency);
      watch_exit(8);
    join
    checks++;
    if (rsp.error || exit_pulses != 1)
      fail($sformatf("partner exit request gave %0d pulses", exit_pulses));
    check_read(find_reg(A_PM_CTRL));

    // Counters read and cleared by the partner, never written
    repeat (5) begin
      @(posedge clk);
      #1;
      evt.pm_exit_fail = 1'b1;
      evt.pm_tx_idle   = 1'b1;
    end
    idle_events(3);
    for (int i = C_PM_ENTRIES; i < NUM_BASE_COUNTERS; i++) begin
      logic [31:0] exp;
      partner(1'b0, counter_addr(i), 32'h0, 4'h0, rsp, latency);
      exp = expect_read(find_reg(counter_addr(i)));
      checks++;
      if (rsp.error || rsp.rdata !== exp)
        fail($sformatf("partner read of %s: %h, expected %h", counter_names[i], rsp.rdata, exp));
      check_read(find_reg(counter_addr(i)));
      partner(1'b1, counter_addr(i), 32'h0, 4'hF, rsp, latency);
      if (!rsp.error) fail($sformatf("partner write of %s not refused", counter_names[i]));
    end
    partner(1'b1, A_PM_STATUS, 32'h0, 4'hF, rsp, latency);
    if (!rsp.error) fail("partner write of PM_STATUS not refused");
    partner(1'b0, 16'h026C, 32'h0, 4'h0, rsp, latency);
    if (!rsp.error) fail("partner read of 0x026C not refused");
    partner(1'b0, 16'h01DC, 32'h0, 4'h0, rsp, latency);
    if (!rsp.error) fail("partner read of 0x01DC not refused");

    // Local accesses to the partner's idle registers
    apb(1'b1, 16'h8000 | A_PM_TIMERS, 32'h0123_4567, 4'hF, got, err, waits);
    checks++;
    if (err || last_rreq.addr !== A_PM_TIMERS || last_rreq.write !== 1'b1
        || last_rreq.wdata !== 32'h0123_4567 || last_rreq.strb !== 4'hF)
      fail("window write of PM_TIMERS not sent as a partner write");
    apb(1'b0, 16'h8000 | counter_addr(C_PM_TX_IDLE_CYCLES), 32'h0, 4'h0, got, err, waits);
    if (err || last_rreq.addr !== counter_addr(C_PM_TX_IDLE_CYCLES) || last_rreq.write !== 1'b0)
      fail("window read of PM_TX_IDLE_CYCLES not sent as a partner read");
    if (got !== ({17'h0, counter_addr(C_PM_TX_IDLE_CYCLES)} ^ 32'hA5A5_0000))
      fail($sformatf("window read of PM_TX_IDLE_CYCLES returned %h", got));
  endtask

  // ==========================================================================
  // Lane FEC
  // ==========================================================================

  function automatic fec_cnt_t random_fec_cnt();
    fec_cnt_t f;
    f.corrected     = 2'($urandom % 3);
    f.uncorrectable = 2'($urandom % 3);
    for (int p = 0; p < NUM_PHY_LANES; p++) f.lane[p] = 2'($urandom % 3);
    return f;
  endfunction

  // Sets every FEC count of one cycle by the counter index
  function automatic fec_cnt_t fec_cnt_of(int unsigned cycle_index);
    fec_cnt_t f;
    f.corrected     = 2'(cycle_index % 3);
    f.uncorrectable = 2'((cycle_index + 1) % 3);
    for (int p = 0; p < NUM_PHY_LANES; p++) f.lane[p] = 2'((cycle_index + 2 + p) % 3);
    return f;
  endfunction

  function automatic logic [3:0] limit_in_use(logic [31:0] fec_ctrl);
    return fec_ctrl[0] ? fec_ctrl[15:12] : fec_ctrl[11:8];
  endfunction

  // Every combination of REQUEST, LIMIT and FEC_LIMIT, and the byte strobes
  task automatic test_fec_ctrl();
    logic [31:0] got;
    bit err;
    check_read(find_reg(A_FEC_CTRL));
    check_cfg();
    checks++;
    if (cfg.fec_request !== 1'b0 || cfg.mismatch_limit !== 4'd0)
      fail("FEC configuration after reset is not REQUEST 0 and limit 0");
    for (int request = 0; request < 2; request++) begin
      for (int limit = 0; limit < 16; limit++) begin
        for (int fec_limit = 0; fec_limit < 16; fec_limit++) begin
          logic [31:0] data;
          data = ($urandom & ~FEC_CTRL_MASK) | 32'(request) | 32'(limit << 8) |
              32'(fec_limit << 12);
          wr(A_FEC_CTRL, data, 4'hF, err);
          if (err) fail("write of FEC_CTRL gave PSLVERR");
          rw_value[A_FEC_CTRL] = data & FEC_CTRL_MASK;
          checks++;
          if (cfg.fec_request !== 1'(request) ||
              cfg.mismatch_limit !== 4'(request ? fec_limit : limit))
            fail($sformatf(
                 "FEC_CTRL %h gave fec_request %0d and mismatch_limit %0d",
                 data,
                 cfg.fec_request,
                 cfg.mismatch_limit
                 ));
        end
      end
      check_read(find_reg(A_FEC_CTRL));
    end

    // A write of byte 0 alone keeps both limits, a write of byte 1 keeps REQUEST
    wr(A_FEC_CTRL, 32'h0000_7300, 4'hF, err);
    wr(A_FEC_CTRL, 32'h0000_FF01, 4'h1, err);
    rd(A_FEC_CTRL, got, err);
    checks++;
    if (got !== 32'h0000_7301 || cfg.mismatch_limit !== 4'd7)
      fail($sformatf("FEC_CTRL after a byte 0 write: %h, limit %0d", got, cfg.mismatch_limit));
    wr(A_FEC_CTRL, 32'h0000_A500, 4'h2, err);
    rd(A_FEC_CTRL, got, err);
    checks++;
    if (got !== 32'h0000_A501 || cfg.mismatch_limit !== 4'hA)
      fail($sformatf("FEC_CTRL after a byte 1 write: %h, limit %0d", got, cfg.mismatch_limit));
    wr(A_FEC_CTRL, 32'hFFFF_00FE, 4'hD, err);
    rd(A_FEC_CTRL, got, err);
    checks++;
    if (got !== 32'h0000_A500 || cfg.fec_request !== 1'b0 || cfg.mismatch_limit !== 4'h5)
      fail($sformatf("FEC_CTRL after clearing REQUEST: %h, limit %0d", got, cfg.mismatch_limit));
    rw_value[A_FEC_CTRL] = 32'h0000_A500;
    check_cfg();
  endtask

  task automatic expect_fec_status(input logic [31:0] expected, input string when);
    logic [31:0] got;
    bit err;
    rd(A_FEC_STATUS, got, err);
    checks++;
    if (err || got !== expected)
      fail($sformatf("FEC_STATUS %s: %h, expected %h", when, got, expected));
  endtask

  task automatic set_state(input ltsm_state_e next, input int unsigned cycles);
    @(posedge clk);
    #1;
    state = next;
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic pulse_link_down();
    @(posedge clk);
    #1;
    evt.link_down = 1'b1;
    @(posedge clk);
    #1;
    evt.link_down = 1'b0;
  endtask

  // Loaded values show after lane repair and return to reset at a link-down
  task automatic test_fec_status();
    logic [31:0] loaded;
    do_reset(4);
    tx_fec              = 1'b1;
    rx_fec              = 1'b1;
    partner_fec_request = 1'b1;
    tx_parity_lane      = 5'd16;
    rx_parity_lane      = 5'd8;
    loaded              = 32'h0008_1007;
    set_state(LT_ACTIVE, 3);
    expect_fec_status(FEC_STATUS_RESET, "after reset");
    set_state(LT_REPAIR, 4);
    expect_fec_status(FEC_STATUS_RESET, "in lane repair");
    set_state(LT_PARAM, 2);
    expect_fec_status(loaded, "after lane repair");
    set_state(LT_ACTIVE, 2);
    expect_fec_status(loaded, "in the active state");

    // The fields follow their inputs while shown
    tx_fec         = 1'b0;
    tx_parity_lane = 5'd31;
    expect_fec_status(32'h0008_1F06, "without transmit FEC");
    rx_parity_lane      = 5'd17;
    partner_fec_request = 1'b0;
    expect_fec_status(32'h0011_1F02, "with receive parity lane 17");

    // Link-down, then a failed repair that does not reach parameter exchange
    pulse_link_down();
    expect_fec_status(FEC_STATUS_RESET, "after a link-down");
    set_state(LT_RESET, 2);
    set_state(LT_REPAIR, 3);
    set_state(LT_RESET, 2);
    expect_fec_status(FEC_STATUS_RESET, "after a failed lane repair");
    set_state(LT_REPAIR, 3);
    set_state(LT_PARAM, 1);
    expect_fec_status(32'h0011_1F02, "after the next lane repair");

    // A link-down during a read is seen by that read
    fork
      expect_fec_status(FEC_STATUS_RESET, "in the cycle of a link-down");
      begin
        repeat (2 + LOCAL_ARRIVAL) @(posedge clk);
        #1;
        evt.link_down = 1'b1;
        @(posedge clk);
        #1;
        evt.link_down = 1'b0;
      end
    join
    expect_fec_status(FEC_STATUS_RESET, "after a link-down in a read");

    // A write is refused and changes nothing
    begin
      bit err;
      wr(A_FEC_STATUS, 32'hFFFF_FFFF, 4'hF, err);
      checks++;
      if (!err) fail("write of FEC_STATUS gave no PSLVERR");
    end
    set_state(LT_REPAIR, 1);
    set_state(LT_PARAM, 1);
    expect_fec_status(32'h0011_1F02, "after a refused write");

    // Reset hides the loaded values again
    do_reset(4);
    expect_fec_status(FEC_STATUS_RESET, "after a reset");
  endtask

  // Increments of 0, 1 and 2 on every FEC counter, saturation and reads
  // that meet an increment
  task automatic test_fec_counters();
    int unsigned expected[NUM_FEC_COUNTERS];
    check_all_rc();
    expected = '{default: 0};
    for (int k = 0; k < 12; k++) begin
      fec_cnt_t f;
      f = fec_cnt_of(k);
      @(posedge clk);
      #1;
      fec_cnt = f;
      expected[0] += f.corrected;
      expected[1] += f.uncorrectable;
      for (int p = 0; p < NUM_PHY_LANES; p++) expected[2+p] += f.lane[p];
    end
    idle_events(3);
    for (int i = 0; i < NUM_FEC_COUNTERS; i++) begin
      logic [31:0] got;
      bit err;
      rd(counter_addr(C_FEC_CORRECTED + i), got, err);
      checks++;
      if (err || got != expected[i] || expected[i] != 12)
        fail($sformatf(
             "%s read %0d after 12 cycles of 0, 1 and 2, expected %0d",
             counter_names[C_FEC_CORRECTED+i],
             got,
             expected[i]
             ));
      cnt_model[C_FEC_CORRECTED+i] = 0;
    end

    // A single 1 or 2 reaches only its own counter
    for (int i = 0; i < NUM_FEC_COUNTERS; i++) begin
      fec_cnt_t f;
      f = '0;
      if (i == 0) f.corrected = 2'd2;
      else if (i == 1) f.uncorrectable = 2'd1;
      else f.lane[i-2] = 2'(1 + i % 2);
      @(posedge clk);
      #1;
      fec_cnt = f;
      idle_events(3);
      check_all_rc();
    end

    // Random counts, then saturation from near the top
    repeat (200) begin
      @(posedge clk);
      #1;
      fec_cnt = random_fec_cnt();
    end
    idle_events(3);
    check_all_rc();
    for (int i = 0; i < NUM_FEC_COUNTERS; i++) begin
      preset_counter(C_FEC_CORRECTED + i, 32'hFFFF_FFFC + 32'(i % 3));
    end
    @(posedge clk);
    #1;
    fec_cnt = fec_cnt_of(0);
    @(posedge clk);
    #1;
    fec_cnt = '1;
    for (int p = 0; p < NUM_PHY_LANES; p++) fec_cnt.lane[p] = 2'd2;
    fec_cnt.corrected     = 2'd2;
    fec_cnt.uncorrectable = 2'd2;
    @(posedge clk);
    #1;
    fec_cnt = fec_cnt_of(1);
    idle_events(3);
    for (int i = 0; i < NUM_FEC_COUNTERS; i++) begin
      checks++;
      if (cnt_model[C_FEC_CORRECTED+i] < 64'hFFFF_FFFF)
        fail($sformatf("%s preset did not reach the top", counter_names[C_FEC_CORRECTED+i]));
    end
    check_all_rc();

    // Exactly onto the top
    preset_counter(C_FEC_LANE + 17, 32'hFFFF_FFFD);
    @(posedge clk);
    #1;
    fec_cnt.lane[17] = 2'd2;
    idle_events(3);
    check_all_rc();

    // An increment before, in and after the cycle of the clearing read
    for (int offset = -1; offset <= 1; offset++) begin
      for (int i = 0; i < NUM_FEC_COUNTERS; i += 7) begin
        logic [31:0] got;
        logic [31:0] next;
        bit err;
        fec_cnt_t f;
        f = '0;
        f.corrected = 2'd2;
        f.uncorrectable = 2'd2;
        f.lane = '{default: 2'd2};
        @(posedge clk);
        #1;
        fec_cnt = fec_cnt_of(2);
        idle_events(3);
        fork
          rd(counter_addr(C_FEC_CORRECTED + i), got, err);
          begin
            repeat (1 + LOCAL_ARRIVAL + offset) @(posedge clk);
            #1;
            fec_cnt = f;
            @(posedge clk);
            #1;
            fec_cnt = '0;
          end
        join
        idle_events(3);
        rd(counter_addr(C_FEC_CORRECTED + i), next, err);
        checks++;
        begin
          int unsigned earlier;
          fec_cnt_t g;
          g = fec_cnt_of(2);
          earlier = (i == 0) ? g.corrected : (i == 1) ? g.uncorrectable : g.lane[i-2];
          if (offset < 0 && (got != earlier + 2 || next != 0))
            fail($sformatf(
                 "%s with 2 before its clear: %0d then %0d, expected %0d then 0",
                 counter_names[C_FEC_CORRECTED+i],
                 got,
                 next,
                 earlier + 2
                 ));
          if (offset >= 0 && (got != earlier || next != 2))
            fail($sformatf(
                 "%s with 2 at %0d cycles into its clear: %0d then %0d, expected %0d then 2",
                 counter_names[C_FEC_CORRECTED+i],
                 offset,
                 got,
                 next,
                 earlier
                 ));
        end
        cnt_model[C_FEC_CORRECTED+i] = 0;
        check_all_rc();
      end
    end
  endtask

  // Words from 0x0260 on that the register map leaves unmapped
  function automatic bit unmapped_word(logic [15:0] a);
    return (a == 16'h026C) || (a >= 16'h0290 && a <= 16'h02FC) || (a >= 16'h03D8 && a <= 16'h03FC)
        || (a >= 16'h0448);
  endfunction

  // Every word from 0x0260 to 0x7FFC, local and from the partner
  task automatic test_fec_unmapped();
    logic [31:0] got;
    bit err;
    int unsigned count;
    sb_rrsp_t rsp;
    int latency;
    count = 0;
    for (int a = A_LINK_WIDTH; a <= A_UNMAPPED_LAST; a += 4) begin
      if (!unmapped_word(16'(a))) begin
        checks++;
        if (find_reg(16'(a)) < 0) fail($sformatf("mapped %h is missing from the testbench map", a));
        else check_read(find_reg(16'(a)));
        continue;
      end
      checks++;
      if (find_reg(16'(a)) >= 0) fail($sformatf("unmapped %h is in the testbench map", a));
      rd(16'(a), got, err);
      checks++;
      if (!err || got !== 32'h0)
        fail($sformatf("read of unmapped %h: %h, PSLVERR %0d", a, got, err));
      wr(16'(a), $urandom, 4'hF, err);
      if (!err) fail($sformatf("write of unmapped %h gave no PSLVERR", a));
      if (a % 256 == 96 || a == 16'h026C || a == 16'h03D8) begin
        partner(1'b0, 16'(a), 32'h0, 4'h0, rsp, latency);
        if (!rsp.error) fail($sformatf("partner read of unmapped %h not refused", a));
      end
      count++;
    end
    checks++;
    if (count != 7957) fail($sformatf("%0d unmapped words tried, expected 7957", count));

    // Misaligned addresses inside the FEC and bonded link registers
    begin
      logic [15:0] misaligned[7] = '{
          16'h0209,
          16'h020E,
          16'h0213,
          16'h025F,
          16'h0261,
          16'h0302,
          16'h0447
      };
      foreach (misaligned[k]) begin
        rd(misaligned[k], got, err);
        checks++;
        if (!err) fail($sformatf("read of misaligned %h gave no PSLVERR", misaligned[k]));
      end
    end
    foreach (regs[i]) if (regs[i].access == K_RW) check_read(i);
    check_all_rc();
  endtask

  // The C header against the register map of the specification
  import "DPI-C" function int tb_hsd_regs_value(
    input string name,
    input int unsigned arg,
    output int unsigned value
  );

  import "DPI-C" function int tb_hsd_regs_value2(
    input string name,
    input int unsigned arg,
    input int unsigned arg2,
    output int unsigned value
  );

  task automatic expect_header(input string name, input int unsigned arg,
                               input logic [31:0] expected);
    int unsigned value;
    checks++;
    if (tb_hsd_regs_value(name, arg, value) == 0) begin
      fail($sformatf("%s is not in the header table", name));
    end else if (value !== expected) begin
      fail($sformatf("%s(%0d) is %h in the header, expected %h", name, arg, value, expected));
    end
  endtask

  task automatic test_fec_header();
    logic [31:0] got;
    bit err;
    expect_header("HSD_ID", 0, 32'h0000_0000);
    expect_header("HSD_VERSION", 0, 32'h0000_0004);
    expect_header("HSD_ID_VALUE", 0, 32'h4853_4432);
    expect_header("HSD_VERSION_VALUE", 0, VERSION_VALUE);
    expect_header("HSD_VERSION_MAJOR", VERSION_VALUE, 32'd1);
    expect_header("HSD_VERSION_MINOR", VERSION_VALUE, 32'd3);
    expect_header("HSD_FEC_CTRL", 0, 32'h0000_0208);
    expect_header("HSD_FEC_STATUS", 0, 32'h0000_020C);
    expect_header("HSD_CNT_FEC_CORRECTED", 0, 32'h0000_0210);
    expect_header("HSD_CNT_FEC_UNCORRECTABLE", 0, 32'h0000_0214);
    for (int p = 0; p < NUM_PHY_LANES; p++)
      expect_header("HSD_CNT_FEC_LANE", p, 32'h0000_0218 + 32'(4 * p));
    expect_header("HSD_FEC_CTRL_REQUEST", 0, 32'h0000_0001);
    expect_header("HSD_FEC_CTRL_LIMIT_SH", 0, 32'd8);
    expect_header("HSD_FEC_CTRL_LIMIT_MSK", 0, 32'h0000_0F00);
    expect_header("HSD_FEC_CTRL_FEC_LIMIT_SH", 0, 32'd12);
    expect_header("HSD_FEC_CTRL_FEC_LIMIT_MSK", 0, 32'h0000_F000);
    expect_header("HSD_FEC_TX_ON", 0, 32'h0000_0001);
    expect_header("HSD_FEC_RX_ON", 0, 32'h0000_0002);
    expect_header("HSD_FEC_PARTNER_REQUEST", 0, 32'h0000_0004);
    expect_header("HSD_CNT_PM_TX_IDLE_CYCLES", 0, 32'h0000_0204);
    repeat (20) begin
      logic [31:0] v;
      v = $urandom;
      expect_header("HSD_FEC_TX_PARITY", v, 32'(v[12:8]));
      expect_header("HSD_FEC_RX_PARITY", v, 32'(v[20:16]));
    end
    expect_header("HSD_FEC_TX_PARITY", FEC_STATUS_RESET, 32'd31);
    expect_header("HSD_FEC_RX_PARITY", FEC_STATUS_RESET, 32'd31);

    // The hardware at the header's offsets
    rd(16'h0004, got, err);
    checks++;
    if (got !== VERSION_VALUE) fail($sformatf("VERSION read %h", got));
    check_read(find_reg(A_FEC_CTRL));
    check_read(find_reg(A_FEC_STATUS));
  endtask

  // ==========================================================================
  // Bonded link registers
  // ==========================================================================

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] got;
    bit err;
    rd(addr, got, err);
    checks++;
    if (err || got !== expected)
      fail($sformatf("%s: %h with PSLVERR %0d, expected %h", what, got, err, expected));
  endtask

  // Known lanes in both maps: module 0 maps logical lane l to lane l, and
  // module 1 to lane l + 2
  function automatic void set_maps(logic [1:0] tx_set, logic [1:0] rx_set, logic tx_half_set,
                                   logic rx_half_set);
    for (int l = 0; l < NUM_DATA_LANES; l++) begin
      tx_map[l]      = 5'(l);
      rx_map[l]      = 5'(l);
      tx_map_high[l] = 5'(l + 2);
      rx_map_high[l] = 5'(l + 2);
    end
    tx_modules = NUM_MODULES'(tx_set);
    rx_modules = NUM_MODULES'(rx_set);
    tx_half    = tx_half_set;
    rx_half    = rx_half_set;
  endfunction

  // Widths, modules, map fields, module skew and the parity lanes of module 1,
  // against values worked out from the register tables
  task automatic test_bond_regs();
    bit bonded;
    bit err;
    bonded      = (NUM_MODULES > 1);
    tx_fec      = 1'b0;
    rx_fec      = 1'b0;
    module_skew = 12'hFF0;
    skew_valid  = 1'b1;
    skew_apart  = 1'b1;
    set_maps(2'b11, 2'b11, 1'b0, 1'b0);
    do_reset(4);

    // Reset values
    expect_reg(A_LINK_WIDTH, bonded ? 32'h0200_0000 : 32'h0100_0000, "LINK_WIDTH after reset");
    expect_reg(A_FEC_PARITY1, 32'h0, "FEC_PARITY1 after reset");
    expect_reg(A_MODULE_SKEW, bonded ? 32'h0003_0FF0 : 32'h0, "MODULE_SKEW");
    set_state(LT_REPAIR, 2);
    set_state(LT_PARAM, 2);

    // Widths and modules
    if (bonded) begin
      set_maps(2'b11, 2'b01, 1'b0, 1'b0);
      expect_reg(A_LINK_WIDTH, 32'h0213_1020, "LINK_WIDTH at 32 and 16 lanes");
      expect_reg(16'h0030, 32'h0302_0100, "TX_MAP0 at 32 lanes");
      expect_reg(16'h0270, 32'h2524_2322, "TX_MAP4 at 32 lanes");
      expect_reg(16'h027C, 32'h3130_2F2E, "TX_MAP7 at 32 lanes");
      expect_reg(16'h0040, 32'h0302_0100, "RX_MAP0 on module 0");
      expect_reg(16'h0280, 32'h1F1F_1F1F, "RX_MAP4 at 16 lanes");
      expect_reg(16'h028C, 32'h1F1F_1F1F, "RX_MAP7 at 16 lanes");
      set_maps(2'b10, 2'b10, 1'b1, 1'b0);
      expect_reg(A_LINK_WIDTH, 32'h0222_1008, "LINK_WIDTH on module 1");
      expect_reg(16'h0030, 32'h2524_2322, "TX_MAP0 on module 1");
      expect_reg(16'h004C, 32'h3130_2F2E, "RX_MAP3 on module 1");
      expect_reg(16'h0270, 32'h1F1F_1F1F, "TX_MAP4 on module 1");

      // The parity lane of module 1 at half width with FEC is logical lane 8
      tx_fec         = 1'b1;
      tx_parity_high = 5'd17;
      tx_parity_lane = 5'd31;
      expect_reg(16'h0038, 32'h2D2C_2B31, "TX_MAP2 at 8 lanes with FEC on module 1");
      expect_reg(A_FEC_PARITY1, 32'h0000_1101, "FEC_PARITY1 with transmit FEC on module 1");
      rx_fec         = 1'b1;
      rx_parity_high = 5'd16;
      rx_modules     = 2'b01;
      expect_reg(A_FEC_PARITY1, 32'h0000_1101, "FEC_PARITY1 with receive FEC on module 0");
      rx_modules = 2'b11;
      expect_reg(A_FEC_PARITY1, 32'h0010_1103, "FEC_PARITY1 with FEC on both");
      tx_fec = 1'b0;
      expect_reg(A_FEC_PARITY1, 32'h0010_0002, "FEC_PARITY1 without transmit FEC");
      set_maps(2'b00, 2'b00, 1'b0, 1'b0);
      expect_reg(A_LINK_WIDTH, 32'h0200_0000, "LINK_WIDTH without a map");

      // Module skew of both signs
      module_skew = 12'd17;
      skew_valid  = 1'b1;
      skew_apart  = 1'b1;
      expect_reg(A_MODULE_SKEW, 32'h0003_0011, "MODULE_SKEW of 17 words, apart");
      module_skew = 12'hFF0;
      skew_apart  = 1'b0;
      expect_reg(A_MODULE_SKEW, 32'h0001_0FF0, "MODULE_SKEW of -16 words");
    end else begin
      set_maps(2'b01, 2'b01, 1'b0, 1'b1);
      expect_reg(A_LINK_WIDTH, 32'h0111_0810, "LINK_WIDTH at 16 and 8 lanes");
      set_maps(2'b00, 2'b01, 1'b1, 1'b0);
      expect_reg(A_LINK_WIDTH, 32'h0110_1000, "LINK_WIDTH without a transmit map");
      expect_reg(16'h0030, 32'h0302_0100, "TX_MAP0");
      tx_fec         = 1'b1;
      rx_fec         = 1'b1;
      tx_parity_high = 5'd17;
      rx_parity_high = 5'd16;
      for (int i = 0; i < 4; i++) begin
        expect_reg(A_TX_MAP_HIGH + 16'(4 * i), 32'h0, "TX_MAP4 to 7 of one module");
        expect_reg(A_RX_MAP_HIGH + 16'(4 * i), 32'h0, "RX_MAP4 to 7 of one module");
      end
      expect_reg(A_FEC_PARITY1, 32'h0, "FEC_PARITY1 of one module");
      expect_reg(A_MODULE_SKEW, 32'h0, "MODULE_SKEW of one module");
    end

    // Hidden with FEC_STATUS from a link-down
    set_maps(2'b11, 2'b11, 1'b0, 1'b0);
    tx_fec = 1'b1;
    pulse_link_down();
    expect_reg(A_LINK_WIDTH, LINK_WIDTH_RESET, "LINK_WIDTH after a link-down");
    expect_reg(A_FEC_PARITY1, 32'h0, "FEC_PARITY1 after a link-down");
    set_state(LT_REPAIR, 2);
    set_state(LT_PARAM, 2);
    expect_reg(A_LINK_WIDTH, bonded ? 32'h0233_2020 : 32'h0111_1010,
               "LINK_WIDTH after the next lane repair");

    // Writes are refused and change nothing, locally and from the partner
    foreach (regs[i]) begin
      if (regs[i].addr >= A_LINK_WIDTH) begin
        sb_rrsp_t rsp;
        int latency;
        wr(regs[i].addr, 32'hFFFF_FFFF, 4'hF, err);
        checks++;
        if (!err) fail($sformatf("write of %s gave no PSLVERR", regs[i].name));
        if (regs[i].access == K_RO) begin
          partner(1'b0, regs[i].addr, 32'h0, 4'h0, rsp, latency);
          checks++;
          if (rsp.error || rsp.rdata !== status_value(regs[i].addr))
            fail($sformatf("partner read of %s: %h", regs[i].name, rsp.rdata));
          partner(1'b1, regs[i].addr, 32'h0, 4'hF, rsp, latency);
          if (!rsp.error) fail($sformatf("partner write of %s not refused", regs[i].name));
        end
      end
    end

    // IRQ_STATUS holds the link-down above, which only the interrupt test models
    foreach (regs[i]) if (regs[i].access != K_W1C) check_read(i);
  endtask

  // Clear on read of the counters of lanes 18 to 35, and the unacknowledged
  // count of the bonded replay window
  task automatic test_bond_counters();
    logic [31:0] got;
    bit err;
    check_all_rc();
    for (int n = 0; n < 5; n++) begin
      @(posedge clk);
      #1;
      fec_cnt                    = '0;
      fec_cnt.corrected          = 2'd2;
      fec_cnt_high               = '0;
      fec_cnt_high.corrected     = 2'd1;
      fec_cnt_high.uncorrectable = 2'd2;
      for (int p = 0; p < NUM_PHY_LANES; p++) fec_cnt_high.lane[p] = 2'(p % 3);
      move_done = '0;
      move_fail = '0;
      for (int l = NUM_PHY_LANES; l < NUM_LANES; l++) begin
        move_done[l] = (n <= (l - NUM_PHY_LANES) % 4);
        move_fail[l] = (n == 0) && (l % 2 == 1);
      end
      unacked_valid = 1'b1;
      unacked_count = UNACK_COUNT_W'(UNACK_MAX);
    end
    idle_events(3);
    expect_reg(counter_addr(C_FEC_CORRECTED), NUM_MODULES > 1 ? 32'd15 : 32'd10, "FEC_CORRECTED");
    expect_reg(counter_addr(C_FEC_UNCORRECTABLE), NUM_MODULES > 1 ? 32'd10 : 32'd0,
               "FEC_UNCORRECTABLE");
    expect_reg(counter_addr(C_UNACK_FLITS), 32'(5 * UNACK_MAX), "UNACK_FLITS");
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      int unsigned moves;
      moves = 1 + p % 4;
      expect_reg(A_FEC_LANE_HIGH + 16'(4 * p), NUM_MODULES > 1 ? 32'(5 * (p % 3)) : 32'h0,
                 $sformatf("FEC_LANE%0d", NUM_PHY_LANES + p));
      expect_reg(A_FEC_LANE_HIGH + 16'(4 * p), 32'h0, $sformatf(
                 "FEC_LANE%0d after its read", NUM_PHY_LANES + p));
      expect_reg(move_addr(NUM_PHY_LANES + p),
                 NUM_MODULES > 1 ? {16'((NUM_PHY_LANES + p) % 2), 16'(moves)} : 32'h0, $sformatf(
                 "LANE_MOVE%0d", NUM_PHY_LANES + p));
      expect_reg(move_addr(NUM_PHY_LANES + p), 32'h0, $sformatf(
                 "LANE_MOVE%0d after its read", NUM_PHY_LANES + p));
    end
    clear_count_model();
    for (int i = 0; i < NUM_COUNTERS; i++) rd(counter_addr(i), got, err);
    check_all_rc();
  endtask

  // The C header names of the bonded link, against the register tables
  task automatic test_bond_header();
    for (int n = 0; n < 8; n++) begin
      expect_header("HSD_TX_MAP", n, (n < 4) ? 32'h0030 + 32'(4 * n) : 32'h0270 + 32'(4 * (n - 4)));
      expect_header("HSD_RX_MAP", n, (n < 4) ? 32'h0040 + 32'(4 * n) : 32'h0280 + 32'(4 * (n - 4)));
    end
    for (int l = 0; l < MAP_LANES; l++) begin
      expect_header("HSD_LANE_STATUS", l, 32'(lane_addr(l)));
      expect_header("HSD_LANE_EYE", l, 32'(lane_addr(l) + 16'h4));
      expect_header("HSD_LANE_MOVE", l, 32'(move_addr(l)));
      expect_header("HSD_CNT_FEC_LANE", l,
                    (l < NUM_PHY_LANES) ? 32'h0218 + 32'(4 * l) : 32'h0400 + 32'(4 * (l - 18)));
    end
    expect_header("HSD_LINK_WIDTH", 0, 32'h0000_0260);
    expect_header("HSD_MODULE_SKEW", 0, 32'h0000_0264);
    expect_header("HSD_FEC_PARITY1", 0, 32'h0000_0268);
    expect_header("HSD_SKEW_VALID", 0, 32'h0001_0000);
    expect_header("HSD_SKEW_APART", 0, 32'h0002_0000);
    expect_header("HSD_PM_HOLD_URGENT", 0, 32'h0040_0000);
    expect_header("HSD_WIDTH_TX_LANES", 32'h0233_2020, 32'd32);
    expect_header("HSD_WIDTH_RX_LANES", 32'h0222_1008, 32'd16);
    expect_header("HSD_WIDTH_TX_MODULES", 32'h0213_1020, 32'd3);
    expect_header("HSD_WIDTH_RX_MODULES", 32'h0213_1020, 32'd1);
    expect_header("HSD_WIDTH_BUILD_MODULES", 32'h0213_1020, 32'd2);
    expect_header("HSD_WIDTH_BUILD_MODULES", 32'h0100_0000, 32'd1);
    expect_header("HSD_SKEW_WORDS", 32'h0003_0011, 32'd17);
    expect_header("HSD_SKEW_WORDS", 32'h0001_0FF0, -32'sd16);
    expect_header("HSD_SKEW_WORDS", 32'h0000_0800, -32'sd2048);
    expect_header("HSD_SKEW_WORDS", 32'h0000_07FF, 32'd2047);
    for (int k = 0; k < 4; k++) begin
      int unsigned value;
      checks++;
      if (tb_hsd_regs_value2(
              "HSD_MAP_MODULE", 32'h2D2C_2B31 ^ (32'h20 << (8 * k)), k, value
          ) == 0 || value != 0)
        fail($sformatf("HSD_MAP_MODULE of byte %0d with MODULE 0 gave %0d", k, value));
      checks++;
      if (tb_hsd_regs_value2(
              "HSD_MAP_MODULE", 32'h0000_0000 | (32'h20 << (8 * k)), k, value
          ) == 0 || value != 1)
        fail($sformatf("HSD_MAP_MODULE of byte %0d with MODULE 1 gave %0d", k, value));
    end
    check_read(find_reg(A_LINK_WIDTH));
    check_read(find_reg(A_MODULE_SKEW));
    check_read(find_reg(A_FEC_PARITY1));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  // FEC_STATUS shows reset values from reset or a link-down event until the
  // training state passes from lane repair to parameter exchange
  always @(posedge clk) begin
    if (!rst_n || evt.link_down) fec_status_hidden = 1'b1;
    else if (last_state == LT_REPAIR && state == LT_PARAM) fec_status_hidden = 1'b0;
    last_state = rst_n ? state : LT_RESET;
  end

  // Random events, counted when the DUT samples them
  always @(posedge clk) begin
    if (rst_n) begin
      count_vec_t inc;
      inc = evt_increments(evt, unacked_valid, unacked_count, fec_cnt);
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        evt_pulses[i] += inc[i];
        cnt_model[i] += inc[i];
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        move_pulses[l] += move_done[l];
        fail_pulses[l] += move_fail[l];
        move_model[l] += move_done[l];
        fail_model[l] += move_fail[l];
      end
    end
    #1;
    // Directed tests drive the events themselves
    if (evt_random) begin
      evt           = csr_evt_t'($bits(csr_evt_t)'($urandom) & $bits(csr_evt_t)'($urandom));
      evt.link_up   = 1'b0;
      unacked_valid = ($urandom % 8 == 0);
      unacked_count = UNACK_COUNT_W'($urandom % (UNACK_MAX + 1));
      move_done     = NUM_LANES'({$urandom & $urandom, $urandom & $urandom});
      move_fail     = NUM_LANES'({$urandom & $urandom, $urandom & $urandom});
      fec_cnt       = random_fec_cnt();
      fec_cnt_high  = random_fec_cnt();
    end
  end

  initial begin
    void'($value$plusargs("test=%s", test_name));
    build_map();
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    evt           = '0;
    unacked_valid = 1'b0;
    unacked_count = '0;
    move_done     = '0;
    move_fail     = '0;
    fec_cnt       = '0;
    fec_cnt_high  = '0;
    rind_valid    = 1'b0;
    rind_payload  = '0;
    randomize_status();
    rst_n = 1'b0;
    model_reset();
    do_reset(10);

    if (test_name == "reset" || test_name == "all") test_reset_values();
    if (test_name == "access" || test_name == "all") test_access();
    if (test_name == "counters" || test_name == "all") test_counters();
    if (test_name == "irq" || test_name == "all") test_irq();
    if (test_name == "remote" || test_name == "all") test_remote();
    if (test_name == "collide" || test_name == "all") test_collide();
    if (test_name == "reset_mid" || test_name == "all") test_reset_mid();
    if (test_name == "first_access" || test_name == "all") test_first_access();
    if (test_name == "abandon" || test_name == "all") test_abandon();
    if (test_name == "discards" || test_name == "all") test_discards();
    if (test_name == "unacked" || test_name == "all") test_unacked();
    if (test_name == "lane_move" || test_name == "all") test_lane_move();
    if (test_name == "move_saturate" || test_name == "all") test_move_saturate();
    if (test_name == "saturate" || test_name == "all") test_saturate();
    if (test_name == "read_collide" || test_name == "all") test_read_collide();
    if (test_name == "sel_enable" || test_name == "all") test_sel_enable();
    if (test_name == "remote_new" || test_name == "all") test_remote_new();
    if (test_name == "pm_regs" || test_name == "all") test_pm_regs();
    if (test_name == "pm_counters" || test_name == "all") test_pm_counters();
    if (test_name == "pm_remote" || test_name == "all") test_pm_remote();
    if (test_name == "fec_ctrl" || test_name == "all") test_fec_ctrl();
    if (test_name == "fec_status" || test_name == "all") test_fec_status();
    if (test_name == "fec_counters" || test_name == "all") test_fec_counters();
    if (test_name == "fec_header" || test_name == "all") test_fec_header();
    if (test_name == "fec_unmapped") test_fec_unmapped();
    if (test_name == "bond_regs" || test_name == "all") test_bond_regs();
    if (test_name == "bond_counters" || test_name == "all") test_bond_counters();
    if (test_name == "bond_header" || test_name == "all") test_bond_header();

    repeat (5) @(posedge clk);
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
