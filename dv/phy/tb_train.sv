// ============================================================================
// tb_train.sv : link training tests of two dies
// ============================================================================

module tb_train;
  import hsd_pkg::*;

  localparam int NUM_DIES = 2;
  localparam int DIE_A = 0;
  localparam int DIE_B = 1;
  localparam int DIR_AB = 0;
  localparam int DIR_BA = 1;
  localparam int LANES = NUM_PHY_LANES;

  localparam int TRAIN_LIMIT = 60_000;
  localparam int RESET_CYCLES = 24;
  localparam int IDLE_CHECK_CYCLES = 8_000;
  localparam int CODE_TOLERANCE = 2;
  localparam real DISTANCE_LIMIT = 2.0;
  localparam int DRIFT_PERIOD = 8192;
  localparam int POLL_CYCLES = 512;
  localparam real BER_FLIT_RATE = 2.0e-3;
  localparam int BER_CYCLES = 40_000;
  localparam int DRAIN_CYCLES = 400;
  localparam int MARKER_HITS = 3;
  localparam int MARKER_CYCLES = (MARKER_INTERVAL + 1) * 4;
  localparam int MIN_EYE_CODES = 8;
  localparam int APB_TIMEOUT = 20_000;

  // Registers
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_STATUS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_TX_MAP0 = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_RX_MAP0 = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_CRC_ERR = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_MARKER_MISS = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] REG_RETRAIN = 16'h009C;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_DOWN = 16'h00A4;
  localparam logic [APB_ADDR_W-1:0] REG_SB_CRC_ERR = 16'h00A8;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_STATUS = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_EYE = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_MOVE0 = 16'h0190;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [APB_DATA_W-1:0] CTRL_SW_RETRAIN = 32'h0000_0133;
  localparam logic [APB_ADDR_W-1:0] REMOTE_WINDOW = 16'h8000;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4853_4432;
  localparam int STATE_ACTIVE = 7;
  localparam int EYE_TOLERANCE = 3;

  // Low-power idle registers, and the flit state of the channel's monitor
  localparam logic [APB_ADDR_W-1:0] REG_PM_CTRL = 16'h01E0;
  localparam logic [APB_ADDR_W-1:0] REG_PM_ENTRY = 16'h01E4;
  localparam logic [APB_ADDR_W-1:0] REG_PM_TIMERS = 16'h01E8;
  localparam logic [APB_DATA_W-1:0] PM_TIMERS_LONG_STAY = 32'hFFFF_1800;
  localparam logic [APB_DATA_W-1:0] PM_CTRL_EXIT = 32'h0000_0151;
  localparam logic [APB_DATA_W-1:0] PM_ENTRY_RESET = 32'h0000_0100;
  localparam logic [APB_DATA_W-1:0] PM_ENTRY_LONGEST = 32'h0000_FFFF;
  localparam int MONITOR_FLITS = 1;

  // Lane modes of the channel
  localparam int LANE_OK = 0;
  localparam int LANE_DEAD = 1;
  localparam int LANE_STUCK0 = 2;
  localparam int LANE_STUCK1 = 3;
  localparam int LANE_NOISE = 4;

  // --------------------------------------------------------------------------
  // Clock, reset and watchdog
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n          [NUM_DIES];
  int   cycle;
  int   watchdog_limit;
  int   checks;
  int   failures;

  initial clk = 1'b0;
  always #1.25ns clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      failures++;
      $error("cycle %0d: %s", cycle, msg);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Dies
  // --------------------------------------------------------------------------
  phy_words_t                  tx_word    [NUM_DIES];
  phy_words_t                  rx_word    [NUM_DIES];
  phy_mask_t                   rx_valid   [NUM_DIES];
  phy_codes_t                  data_code  [NUM_DIES];
  phy_codes_t                  mon_code   [NUM_DIES];
  phy_words_t                  mon_word   [NUM_DIES];
  phy_mask_t                   clk_good   [NUM_DIES];
  phy_mask_t                   tx_idle    [NUM_DIES];
  phy_mask_t                   rx_sleep   [NUM_DIES];
  phy_mask_t                   rx_idle    [NUM_DIES];
  logic                        sb_clk_out [NUM_DIES];
  logic                        sb_data_out[NUM_DIES];
  logic                        sb_clk_in  [NUM_DIES];
  logic                        sb_data_in [NUM_DIES];
  logic                        link_up    [NUM_DIES];
  logic                        irq        [NUM_DIES];

  logic                        apb_psel   [NUM_DIES];
  logic                        apb_penable[NUM_DIES];
  logic                        apb_pwrite [NUM_DIES];
  logic       [APB_ADDR_W-1:0] apb_paddr  [NUM_DIES];
  logic       [APB_DATA_W-1:0] apb_pwdata [NUM_DIES];
  logic       [APB_DATA_W-1:0] apb_prdata [NUM_DIES];
  logic                        apb_pready [NUM_DIES];
  logic                        apb_pslverr[NUM_DIES];

  // Fabric ports are idle: masters send nothing, subordinates are always
  // ready and have no response pending, the stream sink is always ready.
  for (genvar d = 0; d < NUM_DIES; d++) begin : g_die
    hsd_top u_dut (
        .i_clk             (clk),
        .i_rst_n           (rst_n[d]),
        .i_test_mode       (1'b0),
        .o_phy_tx_word     (tx_word[d]),
        .i_phy_rx_word     (rx_word[d]),
        .i_phy_rx_valid    (rx_valid[d]),
        .o_phy_data_code   (data_code[d]),
        .o_phy_mon_code    (mon_code[d]),
        .i_phy_mon_word    (mon_word[d]),
        .i_phy_clk_good    (clk_good[d]),
        .o_phy_tx_elec_idle(tx_idle[d]),
        .o_phy_rx_low_power(rx_sleep[d]),
        .i_phy_rx_elec_idle(rx_idle[d]),
        .o_sb_clk          (sb_clk_out[d]),
        .o_sb_data         (sb_data_out[d]),
        .i_sb_clk          (sb_clk_in[d]),
        .i_sb_data         (sb_data_in[d]),
        .i_s_axi_awid      ('0),
        .i_s_axi_awaddr    ('0),
        .i_s_axi_awlen     ('0),
        .i_s_axi_awsize    ('0),
        .i_s_axi_awburst   ('0),
        .i_s_axi_awlock    (1'b0),
        .i_s_axi_awcache   ('0),
        .i_s_axi_awprot    ('0),
        .i_s_axi_awqos     ('0),
        .i_s_axi_awregion  ('0),
        .i_s_axi_awuser    ('0),
        .i_s_axi_awvalid   (1'b0),
        .o_s_axi_awready   (),
        .i_s_axi_wdata     ('0),
        .i_s_axi_wstrb     ('0),
        .i_s_axi_wlast     (1'b0),
        .i_s_axi_wvalid    (1'b0),
        .o_s_axi_wready    (),
        .o_s_axi_bid       (),
        .o_s_axi_bresp     (),
        .o_s_axi_bvalid    (),
        .i_s_axi_bready    (1'b1),
        .i_s_axi_arid      ('0),
        .i_s_axi_araddr    ('0),
        .i_s_axi_arlen     ('0),
        .i_s_axi_arsize    ('0),
        .i_s_axi_arburst   ('0),
        .i_s_axi_arlock    (1'b0),
        .i_s_axi_arcache   ('0),
        .i_s_axi_arprot    ('0),
        .i_s_axi_arqos     ('0),
        .i_s_axi_arregion  ('0),
        .i_s_axi_aruser    ('0),
        .i_s_axi_arvalid   (1'b0),
        .o_s_axi_arready   (),
        .o_s_axi_rid       (),
        .o_s_axi_rdata     (),
        .o_s_axi_rresp     (),
        .o_s_axi_rlast     (),
        .o_s_axi_rvalid    (),
        .i_s_axi_rready    (1'b1),
        .o_m_axi_awid      (),
        .o_m_axi_awaddr    (),
        .o_m_axi_awlen     (),
        .o_m_axi_awsize    (),
        .o_m_axi_awburst   (),
        .o_m_axi_awlock    (),
        .o_m_axi_awcache   (),
        .o_m_axi_awprot    (),
        .o_m_axi_awqos     (),
        .o_m_axi_awregion  (),
        .o_m_axi_awuser    (),
        .o_m_axi_awvalid   (),
        .i_m_axi_awready   (1'b1),
        .o_m_axi_wdata     (),
        .o_m_axi_wstrb     (),
        .o_m_axi_wlast     (),
        .o_m_axi_wvalid    (),
        .i_m_axi_wready    (1'b1),
        .i_m_axi_bid       ('0),
        .i_m_axi_bresp     ('0),
        .i_m_axi_bvalid    (1'b0),
        .o_m_axi_bready    (),
        .o_m_axi_arid      (),
        .o_m_axi_araddr    (),
        .o_m_axi_arlen     (),
        .o_m_axi_arsize    (),
        .o_m_axi_arburst   (),
        .o_m_axi_arlock    (),
        .o_m_axi_arcache   (),
        .o_m_axi_arprot    (),
        .o_m_axi_arqos     (),
        .o_m_axi_arregion  (),
        .o_m_axi_aruser    (),
        .o_m_axi_arvalid   (),
        .i_m_axi_arready   (1'b1),
        .i_m_axi_rid       ('0),
        .i_m_axi_rdata     ('0),
        .i_m_axi_rresp     ('0),
        .i_m_axi_rlast     (1'b0),
        .i_m_axi_rvalid    (1'b0),
        .o_m_axi_rready    (),
        .i_msg_tx_valid    (1'b0),
        .i_msg_tx_class    ('0),
        .i_msg_tx_data     ('0),
        .o_msg_tx_credit   (),
        .o_msg_rx_valid    (),
        .o_msg_rx_class    (),
        .o_msg_rx_data     (),
        .i_msg_rx_credit   ('0),
        .i_st_tx_tvalid    (1'b0),
        .o_st_tx_tready    (),
        .i_st_tx_tdata     ('0),
        .i_st_tx_tkeep     ('0),
        .i_st_tx_tlast     (1'b0),
        .o_st_rx_tvalid    (),
        .i_st_rx_tready    (1'b1),
        .o_st_rx_tdata     (),
        .o_st_rx_tkeep     (),
        .o_st_rx_tlast     (),
        .i_apb_psel        (apb_psel[d]),
        .i_apb_penable     (apb_penable[d]),
        .i_apb_pwrite      (apb_pwrite[d]),
        .i_apb_paddr       (apb_paddr[d]),
        .i_apb_pwdata      (apb_pwdata[d]),
        .i_apb_pstrb       (4'hF),
        .i_apb_pprot       ('0),
        .o_apb_prdata      (apb_prdata[d]),
        .o_apb_pready      (apb_pready[d]),
        .o_apb_pslverr     (apb_pslverr[d]),
        .o_link_up         (link_up[d]),
        .o_irq             (irq[d])
    );
  end

  hsd_tb_channel u_channel (
      .i_clk           (clk),
      .i_a_tx_word     (tx_word[DIE_A]),
      .o_a_rx_word     (rx_word[DIE_A]),
      .o_a_rx_valid    (rx_valid[DIE_A]),
      .i_a_data_code   (data_code[DIE_A]),
      .i_a_mon_code    (mon_code[DIE_A]),
      .o_a_mon_word    (mon_word[DIE_A]),
      .o_a_clk_good    (clk_good[DIE_A]),
      .i_a_tx_elec_idle(tx_idle[DIE_A]),
      .i_a_rx_low_power(rx_sleep[DIE_A]),
      .o_a_rx_elec_idle(rx_idle[DIE_A]),
      .i_a_sb_clk      (sb_clk_out[DIE_A]),
      .i_a_sb_data     (sb_data_out[DIE_A]),
      .o_a_sb_clk      (sb_clk_in[DIE_A]),
      .o_a_sb_data     (sb_data_in[DIE_A]),
      .i_b_tx_word     (tx_word[DIE_B]),
      .o_b_rx_word     (rx_word[DIE_B]),
      .o_b_rx_valid    (rx_valid[DIE_B]),
      .i_b_data_code   (data_code[DIE_B]),
      .i_b_mon_code    (mon_code[DIE_B]),
      .o_b_mon_word    (mon_word[DIE_B]),
      .o_b_clk_good    (clk_good[DIE_B]),
      .i_b_tx_elec_idle(tx_idle[DIE_B]),
      .i_b_rx_low_power(rx_sleep[DIE_B]),
      .o_b_rx_elec_idle(rx_idle[DIE_B]),
      .i_b_sb_clk      (sb_clk_out[DIE_B]),
      .i_b_sb_data     (sb_data_out[DIE_B]),
      .o_b_sb_clk      (sb_clk_in[DIE_B]),
      .o_b_sb_data     (sb_data_in[DIE_B])
  );

  // --------------------------------------------------------------------------
  // APB agent
  // --------------------------------------------------------------------------
  task automatic apb_access(int die, bit write, logic [APB_ADDR_W-1:0] addr,
                            logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                            output bit error);
    int waited;
    apb_psel[die]    <= 1'b1;
    apb_penable[die] <= 1'b0;
    apb_pwrite[die]  <= write;
    apb_paddr[die]   <= addr;
    apb_pwdata[die]  <= wdata;
    @(posedge clk);
    apb_penable[die] <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > APB_TIMEOUT) $fatal(1, "APB access to %04h on die %0d never ends", addr, die);
    end while (!apb_pready[die]);
    rdata = apb_prdata[die];
    error = apb_pslverr[die];
    apb_psel[die]    <= 1'b0;
    apb_penable[die] <= 1'b0;
  endtask

  task automatic apb_read(int die, logic [APB_ADDR_W-1:0] addr,
                          output logic [APB_DATA_W-1:0] rdata);
    bit error;
    apb_access(die, 1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("APB read of %04h on die %0d ends in an error", addr, die));
  endtask

  // --------------------------------------------------------------------------
  // Channel expectations
  // --------------------------------------------------------------------------
  // Direction whose receivers belong to a die
  function automatic int rx_dir(int die);
    return (die == DIE_A) ? DIR_BA : DIR_AB;
  endfunction

  function automatic int rx_die(int dir);
    return (dir == DIR_AB) ? DIE_B : DIE_A;
  endfunction

  // Lanes that a receiver must find good, as set up by the test
  bit lane_bad[2][LANES];

  // Codes that pass with the eye where the channel has it now
  function automatic void pass_map(int dir, int lane, output bit pass[NUM_CODES]);
    for (int k = 0; k < NUM_CODES; k++) pass[k] = u_channel.inside_eye(dir, lane, k);
  endfunction

  // Codes the trained lane must end at. Both samplers step together, a code is
  // open when either passes, and each run of open codes is a candidate unless
  // it holds code 0 or 127 or its data eye is too narrow. Runs inside codes 3
  // to 124 are preferred, then the data eye centred nearest code 64, the lower
  // on a tie. The codes are the floor of the centres of the two eyes.
  function automatic bit expected_codes(int dir, int lane, output int data_code,
                                        output int mon_code);
    bit data_pass      [NUM_CODES];
    bit mon_pass       [NUM_CODES];
    bit found;
    bit best_preferred;
    int best_sum;
    int offset;
    offset = u_channel.mon_offset[dir][lane];
    for (int k = 0; k < NUM_CODES; k++) begin
      data_pass[k] = u_channel.inside_eye(dir, lane, k);
      mon_pass[k]  = u_channel.inside_eye(dir, lane, k + offset);
    end
    found          = 1'b0;
    best_preferred = 1'b0;
    best_sum       = 0;
    data_code      = -1;
    mon_code       = -1;
    for (int k = 0; k < NUM_CODES; k++) begin
      if ((data_pass[k] || mon_pass[k]) && (k == 0 || !(data_pass[k-1] || mon_pass[k-1]))) begin
        int last;
        int low;
        int high;
        int mon_low;
        int mon_high;
        bit preferred;
        bit better;
        last     = k;
        low      = -1;
        high     = -1;
        mon_low  = -1;
        mon_high = -1;
        while (last + 1 < NUM_CODES && (data_pass[last+1] || mon_pass[last+1])) last++;
        for (int c = k; c <= last; c++) begin
          if (data_pass[c]) begin
            if (low < 0) low = c;
            high = c;
          end
          if (mon_pass[c]) begin
            if (mon_low < 0) mon_low = c;
            mon_high = c;
          end
        end
        if (k == 0 || last == NUM_CODES - 1 || low < 0 || high - low + 1 < MIN_EYE_CODES) continue;
        preferred = (k > 2) && (last < NUM_CODES - 3);
        better = (preferred == best_preferred) &&
            (abs_int(low + high - NUM_CODES) < abs_int(best_sum - NUM_CODES));
        if (!found || (preferred && !best_preferred) || better) begin
          found          = 1'b1;
          best_preferred = preferred;
          best_sum       = low + high;
          data_code      = (low + high) / 2;
          mon_code       = (mon_low < 0) ? -1 : (mon_low + mon_high) / 2;
        end
      end
    end
    return found;
  endfunction

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  // Physical lanes the transmitter must use, in logical order
  function automatic void expected_lanes(int dir, ref int lanes[$]);
    int good[$];
    int low [$];
    int high[$];
    lanes.delete();
    for (int l = 0; l < LANES; l++) begin
      if (!lane_bad[dir][l]) begin
        good.push_back(l);
        if (l <= NUM_HALF_LANES) low.push_back(l);
        else high.push_back(l);
      end
    end
    if (good.size() >= NUM_DATA_LANES) begin
      for (int i = 0; i < NUM_DATA_LANES; i++) lanes.push_back(good[i]);
    end else if (low.size() >= NUM_HALF_LANES) begin
      for (int i = 0; i < NUM_HALF_LANES; i++) lanes.push_back(low[i]);
    end else if (high.size() >= NUM_HALF_LANES) begin
      for (int i = 0; i < NUM_HALF_LANES; i++) lanes.push_back(high[i]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Link checks
  // --------------------------------------------------------------------------
  int train_cycles [NUM_DIES];
  int release_cycle[NUM_DIES];

  task automatic reset_dies(int hold_a, int hold_b);
    rst_n[DIE_A] <= 1'b0;
    rst_n[DIE_B] <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    fork
      begin
        repeat (hold_a) @(posedge clk);
        rst_n[DIE_A] <= 1'b1;
        release_cycle[DIE_A] = cycle + 1;
      end
      begin
        repeat (hold_b) @(posedge clk);
        rst_n[DIE_B] <= 1'b1;
        release_cycle[DIE_B] = cycle + 1;
      end
    join
  endtask

  // Waits for o_link_up on both dies and records the training time
  task automatic wait_link_up(int limit, string what);
    int start;
    bit up    [NUM_DIES];
    start = (release_cycle[DIE_A] < release_cycle[DIE_B]) ? release_cycle[DIE_A]
                                                            : release_cycle[DIE_B];
    up[DIE_A] = 1'b0;
    up[DIE_B] = 1'b0;
    while (!(up[DIE_A] && up[DIE_B]) && cycle - start < limit) begin
      @(posedge clk);
      for (int d = 0; d < NUM_DIES; d++) begin
        if (!up[d] && link_up[d] === 1'b1) begin
          up[d]           = 1'b1;
          train_cycles[d] = cycle - release_cycle[d];
        end
      end
    end
    check(up[DIE_A] && up[DIE_B], $sformatf(
          "%s: link not up within %0d cycles (A %0b, B %0b)", what, limit, up[DIE_A], up[DIE_B]));
  endtask

  task automatic report_training(string what);
    int worst;
    worst = (train_cycles[DIE_A] > train_cycles[DIE_B]) ? train_cycles[DIE_A] : train_cycles[DIE_B];
    $display("RESULT %s training cycles: die A %0d, die B %0d (limit %0d)", what,
             train_cycles[DIE_A], train_cycles[DIE_B], TRAIN_LIMIT);
    check(worst <= TRAIN_LIMIT, $sformatf("%s: training took %0d cycles", what, worst));
  endtask

  function automatic string window_text(int dir, int lane);
    bit    pass [NUM_CODES];
    string text;
    pass_map(dir, lane, pass);
    text = "";
    for (int k = 0; k < NUM_CODES; k++) begin
      if (pass[k] && (k == 0 || !pass[k-1])) text = {text, $sformatf("%0d-", k)};
      if (pass[k] && (k == NUM_CODES - 1 || !pass[k+1])) text = {text, $sformatf("%0d ", k)};
    end
    return text;
  endfunction

  // Data and monitor codes of every good lane are the ones the sweep rule gives
  function automatic void check_codes(string what);
    for (int dir = 0; dir < 2; dir++) begin
      for (int l = 0; l < LANES; l++) begin
        int    expect_data;
        int    expect_mon;
        int    data;
        int    monitor;
        string name;
        if (lane_bad[dir][l]) continue;
        void'(expected_codes(dir, l, expect_data, expect_mon));
        data    = int'(data_code[rx_die(dir)][l]);
        monitor = int'(mon_code[rx_die(dir)][l]);
        name    = $sformatf("%s: %s lane %0d", what, u_channel.dir_name(dir), l);
        check(data == expect_data, $sformatf(
              "%s data code %0d, expected %0d (data eye %s, monitor offset %0d)",
              name,
              data,
              expect_data,
              window_text(
                  dir, l
              ),
              u_channel.mon_offset[dir][l]
              ));
        check(monitor >= expect_mon - 1 && monitor <= expect_mon + 1, $sformatf(
              "%s monitor code %0d, expected %0d", name, monitor, expect_mon));
      end
    end
  endfunction

  // Data codes of every good lane within the tolerance of the eye centre
  function automatic void check_centred(string what);
    for (int dir = 0; dir < 2; dir++) begin
      for (int l = 0; l < LANES; l++) begin
        int r;
        if (lane_bad[dir][l]) continue;
        r = u_channel.eye_residual(dir, l);
        check(r >= -CODE_TOLERANCE && r <= CODE_TOLERANCE, $sformatf(
              "%s: %s lane %0d data code %0d is %0d codes off the eye centre",
              what,
              u_channel.dir_name(
                  dir
              ),
              l,
              data_code[rx_die(
                  dir
              )][l],
              r
              ));
      end
    end
  endfunction

  // Transmitters use the lanes the map rule gives
  function automatic void check_lanes(string what);
    for (int dir = 0; dir < 2; dir++) begin
      int lanes[$];
      bit same;
      expected_lanes(dir, lanes);
      // The lanes of the last marker count even if the stream was lost later
      same = (u_channel.mon_streams[dir] > 0) && (u_channel.mon[dir].width == lanes.size());
      if (same) begin
        foreach (lanes[i]) if (u_channel.mon[dir].phys[i] != lanes[i]) same = 1'b0;
      end
      check(same, $sformatf(
            "%s: %s markers not on lanes %p (markers seen %0d, width %0d)",
            what,
            u_channel.dir_name(
                dir
            ),
            lanes,
            u_channel.mon_markers[dir],
            u_channel.mon[dir].width
            ));
    end
  endfunction

  // Link state, lane maps and per-lane status in the registers
  task automatic check_registers(string what);
    for (int die = 0; die < NUM_DIES; die++) begin
      logic  [APB_DATA_W-1:0] value;
      int                     tx_lanes[$];
      int                     rx_lanes[$];
      int                     tx_d;
      int                     rx_d;
      string                  name;
      name = $sformatf("%s: die %s", what, (die == DIE_A) ? "A" : "B");
      rx_d = rx_dir(die);
      tx_d = 1 - rx_d;
      expected_lanes(tx_d, tx_lanes);
      expected_lanes(rx_d, rx_lanes);

      apb_read(die, REG_LINK_STATUS, value);
      check(value[3:0] == 4'(STATE_ACTIVE) && value[4], $sformatf(
            "%s LINK_STATUS %08h, not active and up", name, value));
      check(value[5] == (tx_lanes.size() == NUM_HALF_LANES), $sformatf(
            "%s TX_HALF %0b with %0d lanes", name, value[5], tx_lanes.size()));
      check(value[6] == (rx_lanes.size() == NUM_HALF_LANES), $sformatf(
            "%s RX_HALF %0b with %0d lanes", name, value[6], rx_lanes.size()));

      for (int i = 0; i < tx_lanes.size(); i++) begin
        apb_read(die, REG_TX_MAP0 + APB_ADDR_W'(4 * (i / 4)), value);
        check(int'(value[8*(i%4)+:LANE_IDX_W]) == tx_lanes[i], $sformatf(
              "%s TX_MAP logical %0d is lane %0d, expected %0d",
              name,
              i,
              value[8*(i%4)+:LANE_IDX_W],
              tx_lanes[i]
              ));
      end
      for (int i = 0; i < rx_lanes.size(); i++) begin
        apb_read(die, REG_RX_MAP0 + APB_ADDR_W'(4 * (i / 4)), value);
        check(int'(value[8*(i%4)+:LANE_IDX_W]) == rx_lanes[i], $sformatf(
              "%s RX_MAP logical %0d is lane %0d, expected %0d",
              name,
              i,
              value[8*(i%4)+:LANE_IDX_W],
              rx_lanes[i]
              ));
      end

      for (int l = 0; l < LANES; l++) begin
        logic [APB_DATA_W-1:0] eye;
        int                    true_width;
        apb_read(die, REG_LANE_STATUS + APB_ADDR_W'(8 * l), value);
        apb_read(die, REG_LANE_EYE + APB_ADDR_W'(8 * l), eye);
        if (u_channel.lane_mode[rx_d][l] == LANE_DEAD) begin
          check(!value[0], $sformatf("%s lane %0d dead but CLK_GOOD set", name, l));
        end
        if (lane_bad[rx_d][l]) continue;
        check(value[3:0] == 4'hF, $sformatf("%s lane %0d status %08h, not good", name, l, value));
        check(value[14:8] == data_code[die][l], $sformatf(
              "%s lane %0d DATA_CODE %0d, port %0d", name, l, value[14:8], data_code[die][l]));
        // Width of the passing run around the data code
        true_width = 0;
        if (u_channel.inside_eye(rx_d, l, int'(value[14:8]))) begin
          int low;
          int high;
          low  = int'(value[14:8]);
          high = low;
          while (low > 0 && u_channel.inside_eye(rx_d, l, low - 1)) low--;
          while (high < NUM_CODES - 1 && u_channel.inside_eye(rx_d, l, high + 1)) high++;
          true_width = high - low + 1;
        end
        check(eye[6:0] <= value[14:8] && value[14:8] <= eye[14:8], $sformatf(
              "%s lane %0d eye %0d to %0d misses the data code %0d",
              name,
              l,
              eye[6:0],
              eye[14:8],
              value[14:8]
              ));
        check(
            int'(eye[22:16]) >= true_width - EYE_TOLERANCE &&
              int'(eye[22:16]) <= true_width + EYE_TOLERANCE,
            $sformatf("%s lane %0d eye width %0d, channel %0d", name, l, eye[22:16], true_width));
      end
    end
  endtask

  task automatic read_counter(int die, logic [APB_ADDR_W-1:0] addr, output int value);
    logic [APB_DATA_W-1:0] data;
    apb_read(die, addr, data);
    value = int'(data);
  endtask

  // Completed and failed eye-copy moves of every lane of a die, cleared by the read
  task automatic read_moves(int die, output int moves, output int fails);
    logic [APB_DATA_W-1:0] data;
    moves = 0;
    fails = 0;
    for (int l = 0; l < LANES; l++) begin
      apb_read(die, REG_LANE_MOVE0 + APB_ADDR_W'(4 * l), data);
      moves += int'(data[15:0]);
      fails += int'(data[31:16]);
    end
  endtask

  // Link without traffic: stays up, flits flow whenever the lanes carry them
  // (each direction spends most of the time in low-power idle), no monitor
  // error and no lost stream
  task automatic check_idle(int cycles, string what);
    longint unsigned flits      [2];
    longint unsigned ends       [2];
    int              flit_cycles[2];
    int unsigned     errors;
    bit              dropped;
    for (int dir = 0; dir < 2; dir++) begin
      flits[dir] = u_channel.mon_flits[dir];
      ends[dir]  = u_channel.mon_stream_ends[dir];
    end
    errors = u_channel.monitor_errors();
    for (int die = 0; die < NUM_DIES; die++) begin
      int unused;
      read_counter(die, REG_CRC_ERR, unused);
      read_counter(die, REG_MARKER_MISS, unused);
    end
    dropped     = 1'b0;
    flit_cycles = '{0, 0};
    repeat (cycles) begin
      @(posedge clk);
      if (link_up[DIE_A] !== 1'b1 || link_up[DIE_B] !== 1'b1) dropped = 1'b1;
      for (int dir = 0; dir < 2; dir++) begin
        if (u_channel.mon[dir].state == MONITOR_FLITS) flit_cycles[dir]++;
      end
    end
    check(!dropped, $sformatf("%s: link dropped while idle", what));
    for (int dir = 0; dir < 2; dir++) begin
      longint unsigned seen;
      int              expect_flits;
      seen = u_channel.mon_flits[dir] - flits[dir];
      check(flit_cycles[dir] > 0, $sformatf(
            "%s: %s carried no flit in %0d cycles, longer than the refresh interval",
            what,
            u_channel.dir_name(
                dir
            ),
            cycles
            ));
      expect_flits = flit_cycles[dir] / ((u_channel.mon[dir].width == NUM_HALF_LANES) ? 8 : 4) * 9 /
          10;
      check(seen >= expect_flits, $sformatf(
            "%s: %s carried %0d flits in %0d cycles of flits",
            what,
            u_channel.dir_name(
                dir
            ),
            seen,
            flit_cycles[dir]
            ));
      check(u_channel.mon_stream_ends[dir] == ends[dir], $sformatf(
            "%s: %s flit stream lost", what, u_channel.dir_name(dir)));
    end
    check(u_channel.monitor_errors() == errors, $sformatf("%s: flit monitor errors", what));
    for (int die = 0; die < NUM_DIES; die++) begin
      int crc_errors;
      int missed;
      read_counter(die, REG_CRC_ERR, crc_errors);
      read_counter(die, REG_MARKER_MISS, missed);
      check(crc_errors == 0 && missed == 0, $sformatf(
            "%s: die %0d counted %0d CRC errors and %0d missed markers while idle",
            what,
            die,
            crc_errors,
            missed
            ));
    end
  endtask

  // A tracking update walks each monitor across both eye edges for 356
  // cycles. The codes are compared once no monitor code has moved for 128
  // cycles, which is longer than one step of a walk.
  task automatic wait_monitors_parked(string what);
    phy_codes_t last   [NUM_DIES];
    int         still;
    int         waited;
    still  = 0;
    waited = 0;
    for (int d = 0; d < NUM_DIES; d++) last[d] = mon_code[d];
    while (still < 128 && waited < 2_000) begin
      @(posedge clk);
      waited++;
      still++;
      for (int d = 0; d < NUM_DIES; d++) begin
        if (mon_code[d] !== last[d]) still = 0;
        last[d] = mon_code[d];
      end
    end
    check(still >= 128, $sformatf("%s: monitor codes still moving after %0d cycles", what, waited));
  endtask

  // After drift the trained copy is kept, so only fresh training follows the copy rule
  task automatic link_checks(string what, bit copy_rule = 1'b1);
    wait_monitors_parked(what);
    if (copy_rule) check_codes(what);
    else check_centred(what);
    // Let the first marker and flits pass before the lanes are compared
    repeat (64) @(posedge clk);
    check_lanes(what);
    check_registers(what);
    check_idle(IDLE_CHECK_CYCLES, what);
  endtask

  // --------------------------------------------------------------------------
  // Channel set-ups
  // --------------------------------------------------------------------------
  function automatic void set_bad(int dir, int lane, int mode);
    u_channel.set_lane_mode(dir, lane, mode);
    lane_bad[dir][lane] = (mode != LANE_OK);
  endfunction

  function automatic void pick_bad_lanes(int dir, int count, int modes[$]);
    int lane;
    for (int n = 0; n < count; n++) begin
      do lane = $urandom_range(LANES - 1); while (lane_bad[dir][lane]);
      set_bad(dir, lane, modes[n%modes.size()]);
    end
  endfunction

  // Skew so that the comma lands at the given bit offset on the chosen copy
  function automatic void place_comma(int dir, int lane, int offset);
    int code;
    int unused;
    int delay;
    int skew;
    void'(expected_codes(dir, lane, code, unused));
    delay = u_channel.bit_back(dir, lane, code);
    skew  = u_channel.skew_ui[dir][lane] + ((offset - delay) % WORD_W + WORD_W) % WORD_W;
    if (skew > 200) skew -= WORD_W;
    u_channel.set_skew(dir, lane, skew);
  endfunction

  function automatic int comma_offset(int dir, int lane);
    return u_channel.lane_delay_ui(dir, lane) % WORD_W;
  endfunction

  // Lowest low edge or highest high edge of the eyes the data samplers are in
  function automatic int lowest_edge(bit high_end);
    int result;
    result = high_end ? 0 : NUM_CODES - 1;
    for (int dir = 0; dir < 2; dir++) begin
      for (int l = 0; l < LANES; l++) begin
        int code;
        if (lane_bad[dir][l]) continue;
        code = int'(data_code[rx_die(dir)][l]);
        if (!u_channel.inside_eye(dir, l, code)) continue;
        if (high_end) begin
          while (code < NUM_CODES - 1 && u_channel.inside_eye(dir, l, code + 1)) code++;
          if (code > result) result = code;
        end else begin
          while (code > 0 && u_channel.inside_eye(dir, l, code - 1)) code--;
          if (code < result) result = code;
        end
      end
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_basic();
    reset_dies(0, 0);
    wait_link_up(TRAIN_LIMIT * 2, "reset to active");
    report_training("random skew and eyes");
    link_checks("reset to active");
    for (int die = 0; die < NUM_DIES; die++) begin
      logic [APB_DATA_W-1:0] value;
      apb_read(die, REMOTE_WINDOW | REG_ID, value);
      check(value == ID_VALUE, $sformatf("partner ID read from die %0d: %08h", die, value));
    end
  endtask

  task automatic test_eye_end(bit high);
    for (int dir = 0; dir < 2; dir++) begin
      for (int l = 0; l < LANES; l++) begin
        int width;
        width = $urandom_range(48, 24);
        // Near code 0 the lower copy touches code 0; near 127 the upper one
        // touches code 127, so only one copy is usable.
        if (!high) u_channel.set_eye(dir, l, $urandom_range(4), width);
        else u_channel.set_eye(dir, l, CODES_PER_UI - 1 - $urandom_range(4), width);
      end
    end
    reset_dies(0, $urandom_range(200));
    wait_link_up(TRAIN_LIMIT * 2, high ? "eye near 127" : "eye near 0");
    report_training(high ? "eye near code 127" : "eye near code 0");
    link_checks(high ? "eye near 127" : "eye near 0");
  endtask

  task automatic test_comma31();
    int placed[2][$];
    for (int dir = 0; dir < 2; dir++) begin
      for (int l = 0; l < LANES; l++) begin
        // One usable eye copy, so the chosen copy and its bit are known
        u_channel.set_eye(dir, l, 2 + $urandom_range(3), $urandom_range(40, 24));
        if (l % 2 == 0) begin
          place_comma(dir, l, WORD_W - 1);
          placed[dir].push_back(l);
        end else if (l % 4 == 1) begin
          place_comma(dir, l, 0);
        end
      end
    end
    reset_dies(0, 0);
    wait_link_up(TRAIN_LIMIT * 2, "comma at offset 31");
    report_training("comma at bit offset 31");
    for (int dir = 0; dir < 2; dir++) begin
      for (int i = 0; i < placed[dir].size(); i++) begin
        check(comma_offset(dir, placed[dir][i]) == WORD_W - 1, $sformatf(
              "%s lane %0d: comma at offset %0d, not 31",
              u_channel.dir_name(
                  dir
              ),
              placed[dir][i],
              comma_offset(
                  dir, placed[dir][i]
              )
              ));
      end
    end
    link_checks("comma at offset 31");
  endtask

  task automatic test_skew8();
    int late   [2];
    int base;
    int centre;
    int width;
    base = $urandom_range(40);
    for (int dir = 0; dir < 2; dir++) begin
      // One usable eye copy, so every lane samples the same bit of the eye
      centre    = 2 + $urandom_range(3);
      width     = $urandom_range(40, 28);
      late[dir] = $urandom_range(LANES - 1);
      for (int l = 0; l < LANES; l++) begin
        u_channel.set_skew(dir, l, (l == late[dir]) ? base + 8 * WORD_W : base);
        u_channel.set_eye(dir, l, centre, width);
      end
    end
    reset_dies(0, 0);
    wait_link_up(TRAIN_LIMIT * 2, "skew of 8 words");
    report_training("skew of 8 words");
    for (int dir = 0; dir < 2; dir++) begin
      int other;
      other = (late[dir] + 1) % LANES;
      check(u_channel.lane_delay_ui(dir, late[dir]) - u_channel.lane_delay_ui(dir, other
            ) == 8 * WORD_W, $sformatf(
            "%s lane %0d: skew %0d UI",
            u_channel.dir_name(
                dir
            ),
            late[dir],
            u_channel.lane_delay_ui(
                dir, late[dir]
            ) - u_channel.lane_delay_ui(
                dir, other
            )
            ));
    end
    link_checks("skew of 8 words");
  endtask

  task automatic test_dead(int count);
    int    modes[$];
    string what;
    what = $sformatf("%0d bad lanes", count);
    case (count)
      1:       modes = '{LANE_DEAD};
      2:       modes = '{LANE_DEAD, LANE_STUCK0};
      default: modes = '{LANE_DEAD, LANE_NOISE, LANE_STUCK1};
    endcase
    pick_bad_lanes(DIR_AB, count, modes);
    pick_bad_lanes(DIR_BA, (count > 2) ? 1 : count, modes);
    reset_dies(0, $urandom_range(100));
    wait_link_up(TRAIN_LIMIT * 2, what);
    report_training(what);
    link_checks(what);
  endtask

  // Three bad lanes among lanes 0 to 8 leave half width on lanes 9 to 17
  task automatic test_dead_low();
    int lanes[$];
    for (int l = 0; l <= NUM_HALF_LANES; l++) lanes.push_back(l);
    lanes.shuffle();
    set_bad(DIR_AB, lanes[0], LANE_DEAD);
    set_bad(DIR_AB, lanes[1], LANE_DEAD);
    set_bad(DIR_AB, lanes[2], LANE_NOISE);
    reset_dies($urandom_range(100), 0);
    wait_link_up(TRAIN_LIMIT * 2, "bad lanes low");
    report_training("three bad lanes among 0 to 8");
    link_checks("bad lanes low");
  endtask

  // One die leaves reset long after the other
  task automatic test_late();
    int late;
    late = $urandom_range(20_000, 2_000);
    $display("die B leaves reset %0d cycles after die A", late);
    reset_dies(0, late);
    // Training time counts from the later release
    release_cycle[DIE_A] = release_cycle[DIE_B];
    wait_link_up(TRAIN_LIMIT * 2, "late partner");
    report_training("late partner");
    link_checks("late partner");
  endtask

  task automatic test_sideband();
    int flips;
    u_channel.corrupt_sideband(DIR_AB, 3);
    u_channel.corrupt_sideband(DIR_BA, 2);
    u_channel.set_sb_error(DIR_AB, 0.002, 0.001);
    u_channel.set_sb_error(DIR_BA, 0.002, 0.001);
    reset_dies(0, 0);
    wait_link_up(TRAIN_LIMIT * 4, "sideband corrupted");
    u_channel.set_sb_error(DIR_AB, 0.0, 0.0);
    u_channel.set_sb_error(DIR_BA, 0.0, 0.0);
    flips = u_channel.sb_flips[DIR_AB] + u_channel.sb_flips[DIR_BA] + u_channel.sb_drops[DIR_AB] +
            u_channel.sb_drops[DIR_BA];
    $display("RESULT sideband corrupted: training cycles A %0d, B %0d, %0d bits hit",
             train_cycles[0], train_cycles[1], flips);
    check(flips >= 5, $sformatf("only %0d sideband bits were corrupted", flips));
    begin
      int dropped[NUM_DIES];
      read_counter(DIE_A, REG_SB_CRC_ERR, dropped[DIE_A]);
      read_counter(DIE_B, REG_SB_CRC_ERR, dropped[DIE_B]);
      $display("RESULT sideband frames dropped: die A %0d, die B %0d", dropped[DIE_A],
               dropped[DIE_B]);
      check(dropped[DIE_A] + dropped[DIE_B] > 0, "no corrupted sideband frame was counted");
    end
    link_checks("sideband corrupted");
  endtask

  task automatic test_reset_one();
    int victim;
    int other;
    int down_at;
    victim = $urandom_range(1);
    other  = 1 - victim;
    reset_dies(0, 0);
    wait_link_up(TRAIN_LIMIT * 2, "first link-up");
    report_training("before the reset");
    link_checks("before the reset");

    rst_n[victim] <= 1'b0;
    repeat (RESET_CYCLES + $urandom_range(100)) @(posedge clk);
    rst_n[victim] <= 1'b1;
    release_cycle[victim] = cycle + 1;

    // The partner must see the link go down
    down_at               = -1;
    for (int n = 0; n < TRAIN_LIMIT && down_at < 0; n++) begin
      @(posedge clk);
      if (link_up[other] !== 1'b1) down_at = cycle;
    end
    check(down_at >= 0, "partner never saw the link go down");
    release_cycle[other] = cycle;

    // Sequence numbers, acks and credits start afresh at the next link-up
    while (link_up[DIE_A] !== 1'b1 && link_up[DIE_B] !== 1'b1 &&
           cycle - release_cycle[victim] < 2 * TRAIN_LIMIT) begin
      @(posedge clk);
    end
    u_channel.monitor_clear(DIR_AB);
    u_channel.monitor_clear(DIR_BA);
    wait_link_up(TRAIN_LIMIT * 2, "after the reset");
    report_training("after the reset");
    begin
      int downs;
      read_counter(other, REG_LINK_DOWN, downs);
      check(downs >= 1, $sformatf("partner counted %0d link-down events", downs));
    end
    link_checks("after the reset");
  endtask

  // Shared with the counter polling that test_drift forks. They are static
  // because Verilator gives a forked process its own copy of the automatic
  // variables of the task that forks it.
  bit drift_polling;
  bit drift_polled;
  int drift_crc_total  [NUM_DIES];
  int drift_retrain_at;
  int drift_leaves;

  task automatic test_drift(bit near_end);
    int              cycles;
    int              worst;
    int              lost;
    longint unsigned ends      [2];
    int unsigned     errors;
    longint unsigned moves;
    bit              was_up;
    bit              long_stay;
    real             far;
    int              far_dir;
    int              far_lane;
    longint          far_cycle;

    if (near_end) begin
      // Wide eyes whose chosen copy drifts toward code 0
      for (int dir = 0; dir < 2; dir++) begin
        for (int l = 0; l < LANES; l++) u_channel.set_eye(dir, l, 34 + $urandom_range(4), 52);
      end
    end
    reset_dies(0, 0);
    wait_link_up(TRAIN_LIMIT * 2, "drift");
    report_training("drift");
    link_checks("before drift");

    // A receiver moves lanes only while the partner's transmitter is awake,
    // about one lane per idle round. Every lane reaches the range guard at
    // once here, so the stay time is set to its longest, which lets all of
    // them move in one round. With +default_timers the reset values stay.
    long_stay = near_end && $test$plusargs("moves") && !$test$plusargs("sw_retrain");
    if ($test$plusargs("default_timers")) long_stay = 1'b0;
    if (long_stay) begin
      for (int die = 0; die < NUM_DIES; die++) begin
        logic [APB_DATA_W-1:0] unused;
        bit                    error;
        apb_access(die, 1'b1, REG_PM_TIMERS, PM_TIMERS_LONG_STAY, unused, error);
        check(!error, "PM_TIMERS write ends in an error");
      end
    end

    cycles = $test$plusargs("long") ? 200_000 : 104_000;
    for (int dir = 0; dir < 2; dir++) begin
      for (int l = 0; l < LANES; l++) begin
        int step;
        int low;
        int high;
        int code;
        step = near_end ? -1 : (($urandom_range(1) != 0) ? 1 : -1);
        // Away from the near end of the range unless that end is the test, because an
        // edge within two codes of it rightly asks for a retrain
        code = int'(data_code[rx_die(dir)][l]);
        low  = code;
        high = code;
        while (low > 0 && u_channel.inside_eye(dir, l, low - 1)) low--;
        while (high < NUM_CODES - 1 && u_channel.inside_eye(dir, l, high + 1)) high++;
        if (!near_end && step < 0 && low - cycles / DRIFT_PERIOD <= 4) step = 1;
        if (!near_end && step > 0 && high + cycles / DRIFT_PERIOD >= NUM_CODES - 5) step = -1;
        u_channel.set_drift(dir, l, DRIFT_PERIOD, step);
      end
    end
    for (int dir = 0; dir < 2; dir++) ends[dir] = u_channel.mon_stream_ends[dir];
    errors = u_channel.monitor_errors();
    was_up = 1'b1;
    for (int die = 0; die < NUM_DIES; die++) begin
      int unused;
      int unused_fails;
      read_counter(die, REG_CRC_ERR, unused);
      read_counter(die, REG_RETRAIN, unused);
      read_moves(die, unused, unused_fails);
      drift_crc_total[die] = 0;
    end
    cycles    = $test$plusargs("long") ? 200_000 : 104_000;
    worst     = 0;
    lost      = 0;
    far       = 0.0;
    far_dir   = -1;
    far_lane  = -1;
    far_cycle = -1;

    // CRC error counters polled, so that errors can be placed against retrains.
    // With +sw_retrain=N the poller also asks die A for a retrain N cycles in,
    // which sweeps the lanes again while their eyes are near code 32.
    if (!$value$plusargs("sw_retrain=%d", drift_retrain_at)) drift_retrain_at = -1;
    drift_retrain_at += (drift_retrain_at >= 0) ? cycle : 0;
    drift_leaves  = 0;
    drift_polling = 1'b1;
    drift_polled  = 1'b0;
    fork
      begin
        while (drift_polling) begin
          repeat (POLL_CYCLES) @(posedge clk);
          if (drift_retrain_at >= 0 && cycle >= drift_retrain_at) begin
            logic [APB_DATA_W-1:0] unused;
            bit                    error;
            $display("cycle %0d: software retrain of die A", cycle);
            apb_access(DIE_A, 1'b1, REG_CTRL, CTRL_SW_RETRAIN, unused, error);
            check(!error, "CTRL write for a software retrain ends in an error");
            drift_retrain_at = -1;
          end
          for (int die = 0; die < NUM_DIES; die++) begin
            int count;
            read_counter(die, REG_CRC_ERR, count);
            if (count > 0) begin
              $display("cycle %0d: die %0d counted %0d CRC errors", cycle, die, count);
            end
            drift_crc_total[die] += count;
          end
        end
        drift_polled = 1'b1;
      end
    join_none

    for (int n = 0; n < cycles; n++) begin
      bit up;
      @(posedge clk);
      up = (link_up[DIE_A] === 1'b1) && (link_up[DIE_B] === 1'b1);
      if (up != was_up) begin
        $display("cycle %0d: link %s, eye edges from code %0d to %0d", cycle,
                 up ? "active again" : "left the active state", lowest_edge(1'b0), lowest_edge(1'b1
                 ));
        if (!up) drift_leaves++;
        was_up = up;
      end
      if (!up) begin
        lost++;
        continue;
      end

      // Applied data code against the continuous eye centre, in every cycle
      // in which the lane's word arrives valid
      for (int dir = 0; dir < 2; dir++) begin
        for (int l = 0; l < LANES; l++) begin
          real offset;
          if (u_channel.rx_valid_r[dir][l] !== 1'b1) continue;
          offset = u_channel.centre_offset(dir, l, u_channel.applied_code(dir, l));
          if (offset < 0.0) offset = -offset;
          if (offset > far) begin
            far       = offset;
            far_dir   = dir;
            far_lane  = l;
            far_cycle = cycle;
          end
        end
      end
      if (n % 64 != 0) continue;
      for (int dir = 0; dir < 2; dir++) begin
        for (int l = 0; l < LANES; l++) begin
          int    r;
          string msg;
          r = u_channel.eye_residual(dir, l);
          if (r < 0) r = -r;
          if (r > worst) worst = r;
          if (r > CODE_TOLERANCE) begin
            msg = $sformatf(
                "drift: %s lane %0d data code %0d is %0d codes off centre %0d",
                u_channel.dir_name(
                    dir
                ),
                l,
                data_code[rx_die(
                    dir
                )][l],
                u_channel.eye_residual(
                    dir, l
                ),
                u_channel.eye_centre(
                    dir, l
                )
            );
            check(1'b0, msg);
          end
        end
      end
    end
    drift_polling = 1'b0;
    wait (drift_polled);

    $display("RESULT drift over %0d cycles: worst code error %0d, %0d cycles not active, %0d %s",
             cycles, worst, lost, u_channel.drift_moves[0] + u_channel.drift_moves[1],
             "drift steps");
    check(worst <= CODE_TOLERANCE, "data code left the centre");
    $display("RESULT drift worst distance %0.2f codes (limit %0.2f), %s lane %0d cycle %0d", far,
             DISTANCE_LIMIT, (far_dir < 0) ? "no" : u_channel.dir_name(far_dir), far_lane,
             far_cycle);
    check(far < DISTANCE_LIMIT, $sformatf(
          "drift: %s lane %0d data code %0.2f codes from the eye centre in cycle %0d",
          (far_dir < 0) ? "no" : u_channel.dir_name(
              far_dir
          ),
          far_lane,
          far,
          far_cycle
          ));
    if (!near_end) begin
      check(lost == 0, $sformatf("link left the active state for %0d cycles", lost));
      for (int dir = 0; dir < 2; dir++) begin
        check(u_channel.mon_stream_ends[dir] == ends[dir], $sformatf(
              "%s flit stream lost during drift", u_channel.dir_name(dir)));
      end
    end
    check(u_channel.monitor_errors() == errors, "flit monitor errors during drift");
    for (int die = 0; die < NUM_DIES; die++) begin
      int crc_errors;
      int retrains;
      int moves;
      int fails;
      read_counter(die, REG_CRC_ERR, crc_errors);
      read_counter(die, REG_RETRAIN, retrains);
      read_moves(die, moves, fails);
      crc_errors += drift_crc_total[die];
      $display("RESULT drift die %0d: %0d CRC errors, %0d retrains, %0d eye-copy moves, %0d failed",
               die, crc_errors, retrains, moves, fails);
      check(crc_errors == 0, $sformatf(
            "die %0d counted %0d CRC errors during drift", die, crc_errors));
      if (!near_end || $test$plusargs("moves")) begin
        check(retrains == ($test$plusargs("sw_retrain") ? 1 : 0), $sformatf(
              "die %0d retrained %0d times during drift", die, retrains));
      end
      if (near_end && $test$plusargs("moves")) begin
        check((moves > 0 || $test$plusargs("sw_retrain")) && fails == 0, $sformatf(
              "die %0d made %0d eye-copy moves with %0d failed", die, moves, fails));
      end
    end
    $display("RESULT drift link left the active state %0d times, %0d cycles in all", drift_leaves,
             lost);
    if (near_end && $test$plusargs("moves")) begin
      check(drift_leaves == ($test$plusargs("sw_retrain") ? 1 : 0), $sformatf(
            "link left the active state %0d times for %0d cycles", drift_leaves, lost));
    end
    moves = u_channel.drift_moves[DIR_AB] + u_channel.drift_moves[DIR_BA];
    check(moves >= 2 * LANES * (cycles / DRIFT_PERIOD - 1), "drift did not run");
    for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, 0);

    // Wait for the link before the codes are checked, because a retrain late
    // in the drift may still be sweeping
    begin
      int waited;
      waited = 0;
      while (!(link_up[DIE_A] === 1'b1 && link_up[DIE_B] === 1'b1) && waited < TRAIN_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      if (waited > 0) $display("cycle %0d: link active again after drift", cycle);
      check(link_up[DIE_A] === 1'b1 && link_up[DIE_B] === 1'b1, $sformatf(
            "link not active within %0d cycles after drift", TRAIN_LIMIT));
    end
    link_checks("after drift", 1'b0);
  endtask

  task automatic test_lane_death();
    int dir;
    int lanes    [       $];
    int victim;
    bit went_down[NUM_DIES];
    reset_dies(0, 0);
    wait_link_up(TRAIN_LIMIT * 2, "before the lane dies");
    report_training("before the lane dies");
    link_checks("before the lane dies");

    dir = $urandom_range(1);
    expected_lanes(dir, lanes);
    victim = lanes[$urandom_range(lanes.size()-1)];
    $display("killing %s lane %0d at cycle %0d", u_channel.dir_name(dir), victim, cycle);
    set_bad(dir, victim, LANE_DEAD);

    // A retrain request from either side takes both dies out of the active state
    went_down[DIE_A] = 1'b0;
    went_down[DIE_B] = 1'b0;
    for (int n = 0; n < TRAIN_LIMIT && !(went_down[DIE_A] && went_down[DIE_B]); n++) begin
      @(posedge clk);
      for (int d = 0; d < NUM_DIES; d++) begin
        if (!went_down[d] && link_up[d] !== 1'b1) begin
          went_down[d]     = 1'b1;
          release_cycle[d] = cycle;
        end
      end
    end
    check(went_down[DIE_A] && went_down[DIE_B], $sformatf(
          "dead lane: link left the active state on die A %0b, die B %0b",
          went_down[DIE_A],
          went_down[DIE_B]
          ));
    wait_link_up(TRAIN_LIMIT * 2, "after the retrain");
    $display("RESULT lane death: retrain took %0d cycles on die A, %0d on die B", train_cycles[0],
             train_cycles[1]);
    for (int die = 0; die < NUM_DIES; die++) begin
      int retrains;
      read_counter(die, REG_RETRAIN, retrains);
      check(retrains >= 1, $sformatf("die %0d counted %0d retrains", die, retrains));
    end
    link_checks("after the lane died");
  endtask

  // Wire errors: every flit the channel corrupted is a CRC error at its receiver
  task automatic test_ber();
    longint unsigned corrupted[2];
    int              lost;
    reset_dies(0, 0);
    wait_link_up(TRAIN_LIMIT * 2, "before wire errors");
    report_training("before wire errors");
    link_checks("before wire errors");

    for (int die = 0; die < NUM_DIES; die++) begin
      int unused;
      read_counter(die, REG_CRC_ERR, unused);
      read_counter(die, REG_RETRAIN, unused);
    end
    for (int dir = 0; dir < 2; dir++) begin
      corrupted[dir] = u_channel.mon_corrupted[dir];
      u_channel.set_flit_error_rate(dir, BER_FLIT_RATE);
    end
    lost = 0;
    repeat (BER_CYCLES) begin
      @(posedge clk);
      if (link_up[DIE_A] !== 1'b1 || link_up[DIE_B] !== 1'b1) lost++;
    end
    for (int dir = 0; dir < 2; dir++) u_channel.set_flit_error_rate(dir, 0.0);
    repeat (DRAIN_CYCLES) @(posedge clk);

    check(lost == 0, $sformatf("wire errors: link left the active state for %0d cycles", lost));
    for (int dir = 0; dir < 2; dir++) begin
      int crc_errors;
      int retrains;
      corrupted[dir] = u_channel.mon_corrupted[dir] - corrupted[dir];
      read_counter(rx_die(dir), REG_CRC_ERR, crc_errors);
      read_counter(rx_die(dir), REG_RETRAIN, retrains);
      $display("RESULT wire errors %s: %0d flits corrupted, %0d CRC errors counted, %0d retrains",
               u_channel.dir_name(dir), corrupted[dir], crc_errors, retrains);
      check(corrupted[dir] > 0, "no flit was corrupted");
      check(crc_errors == int'(corrupted[dir]), $sformatf(
            "%s: %0d CRC errors counted for %0d corrupted flits",
            u_channel.dir_name(
                dir
            ),
            crc_errors,
            corrupted[dir]
            ));
      check(retrains == 0, $sformatf("%s: %0d retrains", u_channel.dir_name(dir), retrains));
    end
    link_checks("after wire errors");
  endtask

  // A bit error in a marker costs one missed marker and nothing else
  task automatic test_marker_error();
    longint unsigned ends    [2];
    int unsigned     errors;
    bit              dropped;
    reset_dies(0, 0);
    wait_link_up(TRAIN_LIMIT * 2, "before marker errors");
    report_training("before marker errors");
    link_checks("before marker errors");

    for (int die = 0; die < NUM_DIES; die++) begin
      int unused;
      read_counter(die, REG_CRC_ERR, unused);
      read_counter(die, REG_MARKER_MISS, unused);
      read_counter(die, REG_RETRAIN, unused);
    end

    // Markers go only with flits, so both directions leave idle and stay
    // awake through the hits, with an entry time longer than the phase
    for (int die = 0; die < NUM_DIES; die++) begin
      logic [APB_DATA_W-1:0] unused;
      bit                    error;
      apb_access(die, 1'b1, REG_PM_ENTRY, PM_ENTRY_LONGEST, unused, error);
      check(!error, "PM_ENTRY write ends in an error");
      apb_access(die, 1'b1, REG_PM_CTRL, PM_CTRL_EXIT, unused, error);
      check(!error, "PM_CTRL write ends in an error");
    end
    while (tx_idle[DIE_A] != '0 || tx_idle[DIE_B] != '0) @(posedge clk);
    repeat (MARKER_CYCLES) @(posedge clk);

    for (int dir = 0; dir < 2; dir++) ends[dir] = u_channel.mon_stream_ends[dir];
    errors  = u_channel.monitor_errors();
    dropped = 1'b0;
    for (int dir = 0; dir < 2; dir++) u_channel.corrupt_markers(dir, MARKER_HITS);
    for (int n = 0; n < (MARKER_HITS + 2) * MARKER_CYCLES; n++) begin
      @(posedge clk);
      if (link_up[DIE_A] !== 1'b1 || link_up[DIE_B] !== 1'b1) dropped = 1'b1;
    end

    check(!dropped, "marker errors: link left the active state");
    check(u_channel.monitor_errors() == errors, "marker errors: flit monitor errors");
    for (int dir = 0; dir < 2; dir++) begin
      int crc_errors;
      int missed;
      int retrains;
      check(u_channel.markers_hit[dir] == MARKER_HITS, $sformatf(
            "%s: %0d markers hit", u_channel.dir_name(dir), u_channel.markers_hit[dir]));
      check(u_channel.mon_stream_ends[dir] == ends[dir], $sformatf(
            "%s: flit stream lost", u_channel.dir_name(dir)));
      read_counter(rx_die(dir), REG_CRC_ERR, crc_errors);
      read_counter(rx_die(dir), REG_MARKER_MISS, missed);
      read_counter(rx_die(dir), REG_RETRAIN, retrains);
      $display("RESULT marker errors %s: %0d missed markers, %0d CRC errors, %0d retrains",
               u_channel.dir_name(dir), missed, crc_errors, retrains);
      check(
          missed == MARKER_HITS, $sformatf(
          "%s: %0d missed markers counted for %0d hit", u_channel.dir_name(dir), missed, MARKER_HITS
          ));
      check(crc_errors == 0 && retrains == 0, $sformatf(
            "%s: %0d CRC errors and %0d retrains after marker errors",
            u_channel.dir_name(
                dir
            ),
            crc_errors,
            retrains
            ));
    end
    for (int die = 0; die < NUM_DIES; die++) begin
      logic [APB_DATA_W-1:0] unused;
      bit                    error;
      apb_access(die, 1'b1, REG_PM_ENTRY, PM_ENTRY_RESET, unused, error);
      check(!error, "PM_ENTRY write ends in an error");
      // An exit request is not a quiet cycle, so the entry count starts again
      apb_access(die, 1'b1, REG_PM_CTRL, PM_CTRL_EXIT, unused, error);
      check(!error, "PM_CTRL write ends in an error");
    end
    link_checks("after marker errors");
  endtask

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  initial begin
    string test;
    cycle          = 0;
    checks         = 0;
    failures       = 0;
    watchdog_limit = 400_000;
    for (int d = 0; d < NUM_DIES; d++) begin
      rst_n[d]         = 1'b0;
      apb_psel[d]      = 1'b0;
      apb_penable[d]   = 1'b0;
      apb_pwrite[d]    = 1'b0;
      apb_paddr[d]     = '0;
      apb_pwdata[d]    = '0;
      train_cycles[d]  = 0;
      release_cycle[d] = 0;
    end
    for (int dir = 0; dir < 2; dir++) begin
      for (int l = 0; l < LANES; l++) lane_bad[dir][l] = 1'b0;
    end
    if (!$value$plusargs("test=%s", test)) test = "basic";
    wait (u_channel.configured);
    @(posedge clk);

    case (test)
      "basic":        test_basic();
      "eye_low":      test_eye_end(1'b0);
      "eye_high":     test_eye_end(1'b1);
      "comma31":      test_comma31();
      "skew8":        test_skew8();
      "dead1":        test_dead(1);
      "dead2":        test_dead(2);
      "dead3":        test_dead(3);
      "dead_low":     test_dead_low();
      "late":         test_late();
      "sideband": begin
        watchdog_limit = 600_000;
        test_sideband();
      end
      "reset_one":    test_reset_one();
      "drift": begin
        watchdog_limit = 600_000;
        test_drift(1'b0);
      end
      "drift_edge": begin
        watchdog_limit = 600_000;
        test_drift(1'b1);
      end
      "lane_death":   test_lane_death();
      "ber":          test_ber();
      "marker_error": test_marker_error();
      default:        $fatal(1, "unknown test %s", test);
    endcase

    u_channel.report();
    $display("RESULT %s: %0d checks, %0d failed", test, checks, failures);
    if (checks > 0 && failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
