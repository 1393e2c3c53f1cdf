// ============================================================================
// tb_top.sv : two dies joined through the channel, with traffic tests
// ============================================================================

module tb_top;
  import hsd_pkg::*;
  import hsd_tb_top_pkg::*;


  // --------------------------------------------------------------------------
  // Clock, bundles and wires between the dies
  // --------------------------------------------------------------------------
  logic clk;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  hsd_tb_die_if die_a (.i_clk(clk));
  hsd_tb_die_if die_b (.i_clk(clk));
  hsd_tb_axi_if #(
      .ID_W  (8),
      .ADDR_W(64)
  ) sub_a (
      .i_clk(clk)
  );
  hsd_tb_axi_if #(
      .ID_W  (8),
      .ADDR_W(64)
  ) sub_b (
      .i_clk(clk)
  );
  hsd_tb_axi_if #(
      .ID_W      (8),
      .ADDR_W    (64),
      .TB_MANAGER(1'b0)
  ) mgr_a (
      .i_clk(clk)
  );
  hsd_tb_axi_if #(
      .ID_W      (8),
      .ADDR_W    (64),
      .TB_MANAGER(1'b0)
  ) mgr_b (
      .i_clk(clk)
  );
  hsd_tb_msg_if msg_a (.i_clk(clk));
  hsd_tb_msg_if msg_b (.i_clk(clk));
  hsd_tb_st_if st_a (.i_clk(clk));
  hsd_tb_st_if st_b (.i_clk(clk));
  hsd_tb_apb_if apb_a (.i_clk(clk));
  hsd_tb_apb_if apb_b (.i_clk(clk));

  phy_words_t a_phy_tx_word;
  phy_words_t a_phy_rx_word;
  phy_mask_t  a_phy_rx_valid;
  phy_codes_t a_phy_data_code;
  phy_codes_t a_phy_mon_code;
  phy_words_t a_phy_mon_word;
  phy_mask_t  a_phy_clk_good;
  phy_mask_t  a_phy_tx_elec_idle;
  phy_mask_t  a_phy_rx_low_power;
  phy_mask_t  a_phy_rx_elec_idle;
  logic       a_out_sb_clk;
  logic       a_out_sb_data;
  logic       a_in_sb_clk;
  logic       a_in_sb_data;

  phy_words_t b_phy_tx_word;
  phy_words_t b_phy_rx_word;
  phy_mask_t  b_phy_rx_valid;
  phy_codes_t b_phy_data_code;
  phy_codes_t b_phy_mon_code;
  phy_words_t b_phy_mon_word;
  phy_mask_t  b_phy_clk_good;
  phy_mask_t  b_phy_tx_elec_idle;
  phy_mask_t  b_phy_rx_low_power;
  phy_mask_t  b_phy_rx_elec_idle;
  logic       b_out_sb_clk;
  logic       b_out_sb_data;
  logic       b_in_sb_clk;
  logic       b_in_sb_data;

  // --------------------------------------------------------------------------
  // Dies
  // --------------------------------------------------------------------------
  hsd_top #(
      .AXI_ID_W  (8),
      .AXI_ADDR_W(64),
      .AXI_USER_W(0)
  ) u_die_a (
      .i_clk             (clk),
      .i_rst_n           (die_a.rst_n),
      .i_test_mode       (1'b0),
      .o_phy_tx_word     (a_phy_tx_word),
      .i_phy_rx_word     (a_phy_rx_word),
      .i_phy_rx_valid    (a_phy_rx_valid),
      .o_phy_data_code   (a_phy_data_code),
      .o_phy_mon_code    (a_phy_mon_code),
      .i_phy_mon_word    (a_phy_mon_word),
      .i_phy_clk_good    (a_phy_clk_good),
      .o_phy_tx_elec_idle(a_phy_tx_elec_idle),
      .o_phy_rx_low_power(a_phy_rx_low_power),
      .i_phy_rx_elec_idle(a_phy_rx_elec_idle),
      .o_sb_clk          (a_out_sb_clk),
      .o_sb_data         (a_out_sb_data),
      .i_sb_clk          (a_in_sb_clk),
      .i_sb_data         (a_in_sb_data),
      .i_s_axi_awid      (sub_a.awid),
      .i_s_axi_awaddr    (sub_a.awaddr),
      .i_s_axi_awlen     (sub_a.awlen),
      .i_s_axi_awsize    (sub_a.awsize),
      .i_s_axi_awburst   (sub_a.awburst),
      .i_s_axi_awlock    (sub_a.awlock),
      .i_s_axi_awcache   (sub_a.awcache),
      .i_s_axi_awprot    (sub_a.awprot),
      .i_s_axi_awqos     (sub_a.awqos),
      .i_s_axi_awregion  (sub_a.awregion),
      .i_s_axi_awuser    (1'b0),
      .i_s_axi_awvalid   (sub_a.awvalid),
      .o_s_axi_awready   (sub_a.awready),
      .i_s_axi_wdata     (sub_a.wdata),
      .i_s_axi_wstrb     (sub_a.wstrb),
      .i_s_axi_wlast     (sub_a.wlast),
      .i_s_axi_wvalid    (sub_a.wvalid),
      .o_s_axi_wready    (sub_a.wready),
      .o_s_axi_bid       (sub_a.bid),
      .o_s_axi_bresp     (sub_a.bresp),
      .o_s_axi_bvalid    (sub_a.bvalid),
      .i_s_axi_bready    (sub_a.bready),
      .i_s_axi_arid      (sub_a.arid),
      .i_s_axi_araddr    (sub_a.araddr),
      .i_s_axi_arlen     (sub_a.arlen),
      .i_s_axi_arsize    (sub_a.arsize),
      .i_s_axi_arburst   (sub_a.arburst),
      .i_s_axi_arlock    (sub_a.arlock),
      .i_s_axi_arcache   (sub_a.arcache),
      .i_s_axi_arprot    (sub_a.arprot),
      .i_s_axi_arqos     (sub_a.arqos),
      .i_s_axi_arregion  (sub_a.arregion),
      .i_s_axi_aruser    (1'b0),
      .i_s_axi_arvalid   (sub_a.arvalid),
      .o_s_axi_arready   (sub_a.arready),
      .o_s_axi_rid       (sub_a.rid),
      .o_s_axi_rdata     (sub_a.rdata),
      .o_s_axi_rresp     (sub_a.rresp),
      .o_s_axi_rlast     (sub_a.rlast),
      .o_s_axi_rvalid    (sub_a.rvalid),
      .i_s_axi_rready    (sub_a.rready),
      .o_m_axi_awid      (mgr_a.awid),
      .o_m_axi_awaddr    (mgr_a.awaddr),
      .o_m_axi_awlen     (mgr_a.awlen),
      .o_m_axi_awsize    (mgr_a.awsize),
      .o_m_axi_awburst   (mgr_a.awburst),
      .o_m_axi_awlock    (mgr_a.awlock),
      .o_m_axi_awcache   (mgr_a.awcache),
      .o_m_axi_awprot    (mgr_a.awprot),
      .o_m_axi_awqos     (mgr_a.awqos),
      .o_m_axi_awregion  (mgr_a.awregion),
      .o_m_axi_awuser    (),
      .o_m_axi_awvalid   (mgr_a.awvalid),
      .i_m_axi_awready   (mgr_a.awready),
      .o_m_axi_wdata     (mgr_a.wdata),
      .o_m_axi_wstrb     (mgr_a.wstrb),
      .o_m_axi_wlast     (mgr_a.wlast),
      .o_m_axi_wvalid    (mgr_a.wvalid),
      .i_m_axi_wready    (mgr_a.wready),
      .i_m_axi_bid       (mgr_a.bid),
      .i_m_axi_bresp     (mgr_a.bresp),
      .i_m_axi_bvalid    (mgr_a.bvalid),
      .o_m_axi_bready    (mgr_a.bready),
      .o_m_axi_arid      (mgr_a.arid),
      .o_m_axi_araddr    (mgr_a.araddr),
      .o_m_axi_arlen     (mgr_a.arlen),
      .o_m_axi_arsize    (mgr_a.arsize),
      .o_m_axi_arburst   (mgr_a.arburst),
      .o_m_axi_arlock    (mgr_a.arlock),
      .o_m_axi_arcache   (mgr_a.arcache),
      .o_m_axi_arprot    (mgr_a.arprot),
      .o_m_axi_arqos     (mgr_a.arqos),
      .o_m_axi_arregion  (mgr_a.arregion),
      .o_m_axi_aruser    (),
      .o_m_axi_arvalid   (mgr_a.arvalid),
      .i_m_axi_arready   (mgr_a.arready),
      .i_m_axi_rid       (mgr_a.rid),
      .i_m_axi_rdata     (mgr_a.rdata),
      .i_m_axi_rresp     (mgr_a.rresp),
      .i_m_axi_rlast     (mgr_a.rlast),
      .i_m_axi_rvalid    (mgr_a.rvalid),
      .o_m_axi_rready    (mgr_a.rready),
      .i_msg_tx_valid    (msg_a.tx_valid),
      .i_msg_tx_class    (msg_a.tx_class),
      .i_msg_tx_data     (msg_a.tx_data),
      .o_msg_tx_credit   (msg_a.tx_credit),
      .o_msg_rx_valid    (msg_a.rx_valid),
      .o_msg_rx_class    (msg_a.rx_class),
      .o_msg_rx_data     (msg_a.rx_data),
      .i_msg_rx_credit   (msg_a.rx_credit),
      .i_st_tx_tvalid    (st_a.tx_tvalid),
      .o_st_tx_tready    (st_a.tx_tready),
      .i_st_tx_tdata     (st_a.tx_tdata),
      .i_st_tx_tkeep     (st_a.tx_tkeep),
      .i_st_tx_tlast     (st_a.tx_tlast),
      .o_st_rx_tvalid    (st_a.rx_tvalid),
      .i_st_rx_tready    (st_a.rx_tready),
      .o_st_rx_tdata     (st_a.rx_tdata),
      .o_st_rx_tkeep     (st_a.rx_tkeep),
      .o_st_rx_tlast     (st_a.rx_tlast),
      .i_apb_psel        (apb_a.psel),
      .i_apb_penable     (apb_a.penable),
      .i_apb_pwrite      (apb_a.pwrite),
      .i_apb_paddr       (apb_a.paddr),
      .i_apb_pwdata      (apb_a.pwdata),
      .i_apb_pstrb       (apb_a.pstrb),
      .i_apb_pprot       (apb_a.pprot),
      .o_apb_prdata      (apb_a.prdata),
      .o_apb_pready      (apb_a.pready),
      .o_apb_pslverr     (apb_a.pslverr),
      .o_link_up         (die_a.link_up),
      .o_irq             (die_a.irq)
  );

  hsd_top #(
      .AXI_ID_W  (8),
      .AXI_ADDR_W(64),
      .AXI_USER_W(0)
  ) u_die_b (
      .i_clk             (clk),
      .i_rst_n           (die_b.rst_n),
      .i_test_mode       (1'b0),
      .o_phy_tx_word     (b_phy_tx_word),
      .i_phy_rx_word     (b_phy_rx_word),
      .i_phy_rx_valid    (b_phy_rx_valid),
      .o_phy_data_code   (b_phy_data_code),
      .o_phy_mon_code    (b_phy_mon_code),
      .i_phy_mon_word    (b_phy_mon_word),
      .i_phy_clk_good    (b_phy_clk_good),
      .o_phy_tx_elec_idle(b_phy_tx_elec_idle),
      .o_phy_rx_low_power(b_phy_rx_low_power),
      .i_phy_rx_elec_idle(b_phy_rx_elec_idle),
      .o_sb_clk          (b_out_sb_clk),
      .o_sb_data         (b_out_sb_data),
      .i_sb_clk          (b_in_sb_clk),
      .i_sb_data         (b_in_sb_data),
      .i_s_axi_awid      (sub_b.awid),
      .i_s_axi_awaddr    (sub_b.awaddr),
      .i_s_axi_awlen     (sub_b.awlen),
      .i_s_axi_awsize    (sub_b.awsize),
      .i_s_axi_awburst   (sub_b.awburst),
      .i_s_axi_awlock    (sub_b.awlock),
      .i_s_axi_awcache   (sub_b.awcache),
      .i_s_axi_awprot    (sub_b.awprot),
      .i_s_axi_awqos     (sub_b.awqos),
      .i_s_axi_awregion  (sub_b.awregion),
      .i_s_axi_awuser    (1'b0),
      .i_s_axi_awvalid   (sub_b.awvalid),
      .o_s_axi_awready   (sub_b.awready),
      .i_s_axi_wdata     (sub_b.wdata),
      .i_s_axi_wstrb     (sub_b.wstrb),
      .i_s_axi_wlast     (sub_b.wlast),
      .i_s_axi_wvalid    (sub_b.wvalid),
      .o_s_axi_wready    (sub_b.wready),
      .o_s_axi_bid       (sub_b.bid),
      .o_s_axi_bresp     (sub_b.bresp),
      .o_s_axi_bvalid    (sub_b.bvalid),
      .i_s_axi_bready    (sub_b.bready),
      .i_s_axi_arid      (sub_b.arid),
      .i_s_axi_araddr    (sub_b.araddr),
      .i_s_axi_arlen     (sub_b.arlen),
      .i_s_axi_arsize    (sub_b.arsize),
      .i_s_axi_arburst   (sub_b.arburst),
      .i_s_axi_arlock    (sub_b.arlock),
      .i_s_axi_arcache   (sub_b.arcache),
      .i_s_axi_arprot    (sub_b.arprot),
      .i_s_axi_arqos     (sub_b.arqos),
      .i_s_axi_arregion  (sub_b.arregion),
      .i_s_axi_aruser    (1'b0),
      .i_s_axi_arvalid   (sub_b.arvalid),
      .o_s_axi_arready   (sub_b.arready),
      .o_s_axi_rid       (sub_b.rid),
      .o_s_axi_rdata     (sub_b.rdata),
      .o_s_axi_rresp     (sub_b.rresp),
      .o_s_axi_rlast     (sub_b.rlast),
      .o_s_axi_rvalid    (sub_b.rvalid),
      .i_s_axi_rready    (sub_b.rready),
      .o_m_axi_awid      (mgr_b.awid),
      .o_m_axi_awaddr    (mgr_b.awaddr),
      .o_m_axi_awlen     (mgr_b.awlen),
      .o_m_axi_awsize    (mgr_b.awsize),
      .o_m_axi_awburst   (mgr_b.awburst),
      .o_m_axi_awlock    (mgr_b.awlock),
      .o_m_axi_awcache   (mgr_b.awcache),
      .o_m_axi_awprot    (mgr_b.awprot),
      .o_m_axi_awqos     (mgr_b.awqos),
      .o_m_axi_awregion  (mgr_b.awregion),
      .o_m_axi_awuser    (),
      .o_m_axi_awvalid   (mgr_b.awvalid),
      .i_m_axi_awready   (mgr_b.awready),
      .o_m_axi_wdata     (mgr_b.wdata),
      .o_m_axi_wstrb     (mgr_b.wstrb),
      .o_m_axi_wlast     (mgr_b.wlast),
      .o_m_axi_wvalid    (mgr_b.wvalid),
      .i_m_axi_wready    (mgr_b.wready),
      .i_m_axi_bid       (mgr_b.bid),
      .i_m_axi_bresp     (mgr_b.bresp),
      .i_m_axi_bvalid    (mgr_b.bvalid),
      .o_m_axi_bready    (mgr_b.bready),
      .o_m_axi_arid      (mgr_b.arid),
      .o_m_axi_araddr    (mgr_b.araddr),
      .o_m_axi_arlen     (mgr_b.arlen),
      .o_m_axi_arsize    (mgr_b.arsize),
      .o_m_axi_arburst   (mgr_b.arburst),
      .o_m_axi_arlock    (mgr_b.arlock),
      .o_m_axi_arcache   (mgr_b.arcache),
      .o_m_axi_arprot    (mgr_b.arprot),
      .o_m_axi_arqos     (mgr_b.arqos),
      .o_m_axi_arregion  (mgr_b.arregion),
      .o_m_axi_aruser    (),
      .o_m_axi_arvalid   (mgr_b.arvalid),
      .i_m_axi_arready   (mgr_b.arready),
      .i_m_axi_rid       (mgr_b.rid),
      .i_m_axi_rdata     (mgr_b.rdata),
      .i_m_axi_rresp     (mgr_b.rresp),
      .i_m_axi_rlast     (mgr_b.rlast),
      .i_m_axi_rvalid    (mgr_b.rvalid),
      .o_m_axi_rready    (mgr_b.rready),
      .i_msg_tx_valid    (msg_b.tx_valid),
      .i_msg_tx_class    (msg_b.tx_class),
      .i_msg_tx_data     (msg_b.tx_data),
      .o_msg_tx_credit   (msg_b.tx_credit),
      .o_msg_rx_valid    (msg_b.rx_valid),
      .o_msg_rx_class    (msg_b.rx_class),
      .o_msg_rx_data     (msg_b.rx_data),
      .i_msg_rx_credit   (msg_b.rx_credit),
      .i_st_tx_tvalid    (st_b.tx_tvalid),
      .o_st_tx_tready    (st_b.tx_tready),
      .i_st_tx_tdata     (st_b.tx_tdata),
      .i_st_tx_tkeep     (st_b.tx_tkeep),
      .i_st_tx_tlast     (st_b.tx_tlast),
      .o_st_rx_tvalid    (st_b.rx_tvalid),
      .i_st_rx_tready    (st_b.rx_tready),
      .o_st_rx_tdata     (st_b.rx_tdata),
      .o_st_rx_tkeep     (st_b.rx_tkeep),
      .o_st_rx_tlast     (st_b.rx_tlast),
      .i_apb_psel        (apb_b.psel),
      .i_apb_penable     (apb_b.penable),
      .i_apb_pwrite      (apb_b.pwrite),
      .i_apb_paddr       (apb_b.paddr),
      .i_apb_pwdata      (apb_b.pwdata),
      .i_apb_pstrb       (apb_b.pstrb),
      .i_apb_pprot       (apb_b.pprot),
      .o_apb_prdata      (apb_b.prdata),
      .o_apb_pready      (apb_b.pready),
      .o_apb_pslverr     (apb_b.pslverr),
      .o_link_up         (die_b.link_up),
      .o_irq             (die_b.irq)
  );

  hsd_tb_channel u_channel (
      .i_clk           (clk),
      .i_a_tx_word     (a_phy_tx_word),
      .o_a_rx_word     (a_phy_rx_word),
      .o_a_rx_valid    (a_phy_rx_valid),
      .i_a_data_code   (a_phy_data_code),
      .i_a_mon_code    (a_phy_mon_code),
      .o_a_mon_word    (a_phy_mon_word),
      .o_a_clk_good    (a_phy_clk_good),
      .i_a_tx_elec_idle(a_phy_tx_elec_idle),
      .i_a_rx_low_power(a_phy_rx_low_power),
      .o_a_rx_elec_idle(a_phy_rx_elec_idle),
      .i_a_sb_clk      (a_out_sb_clk),
      .i_a_sb_data     (a_out_sb_data),
      .o_a_sb_clk      (a_in_sb_clk),
      .o_a_sb_data     (a_in_sb_data),
      .i_b_tx_word     (b_phy_tx_word),
      .o_b_rx_word     (b_phy_rx_word),
      .o_b_rx_valid    (b_phy_rx_valid),
      .i_b_data_code   (b_phy_data_code),
      .i_b_mon_code    (b_phy_mon_code),
      .o_b_mon_word    (b_phy_mon_word),
      .o_b_clk_good    (b_phy_clk_good),
      .i_b_tx_elec_idle(b_phy_tx_elec_idle),
      .i_b_rx_low_power(b_phy_rx_low_power),
      .o_b_rx_elec_idle(b_phy_rx_elec_idle),
      .i_b_sb_clk      (b_out_sb_clk),
      .i_b_sb_data     (b_out_sb_data),
      .o_b_sb_clk      (b_in_sb_clk),
      .o_b_sb_data     (b_in_sb_data)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  hsd_tb_cfg       cfg;
  hsd_tb_env       env;
  bit              gen_stop;
  longint unsigned flits_seen    [2];
  int unsigned     resets_seen   [2];
  bit              relink_clear  [2];
  bit              relink_down   [2];
  bit              round_trip_on;

  // Flits for the slot count, and monitor state cleared across link-downs
  always @(negedge clk) begin
    if (env != null) begin
      for (int d = 0; d < 2; d++) begin
        if (env.st[d].resets != resets_seen[d]) begin
          resets_seen[d]  = env.st[d].resets;
          relink_clear[0] = 1'b1;
          relink_clear[1] = 1'b1;
          clear_flit_state();
        end
        if (relink_clear[d] && !env.st[d].link_up) relink_down[d] = 1'b1;
        if (relink_clear[d] && relink_down[d] && env.st[d].link_up) begin
          relink_clear[d] = 1'b0;
          relink_down[d]  = 1'b0;
          clear_flit_state();
        end
      end
      for (int d = 0; d < 2; d++) begin
        if (u_channel.mon_flits[d] != flits_seen[d]) begin
          flits_seen[d] = u_channel.mon_flits[d];
          env.slots[d].flit(u_channel.mon[d].flit);
          if (round_trip_on) round_trip_flit(d);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Round trip on the wire
  // --------------------------------------------------------------------------
  // From the first cycle of a data flit's first transmission to the last
  // cycle of the first clean flit in the other direction whose cumulative ack
  // covers it. Replays are not timed again.
  typedef struct {
    int     seq;
    longint start;
  } sent_flit_t;

  sent_flit_t      unacked         [2] [$];
  bit              newest_known    [2];
  int              newest_seq      [2];
  longint unsigned round_trip_count[2];
  longint unsigned round_trip_sum  [2];
  longint          round_trip_worst[2];

  function automatic void round_trip_clear();
    for (int d = 0; d < 2; d++) begin
      unacked[d].delete();
      newest_known[d] = 1'b0;
    end
  endfunction

  function automatic void round_trip_flit(input int d);
    flit_hdr_t  hdr;
    sent_flit_t sent;
    int         other;
    int         flit_cycles;
    longint     elapsed;
    other       = 1 - d;
    hdr         = flit_hdr_t'(u_channel.mon_last_flit[d][8*240+:32]);
    flit_cycles = (u_channel.mon[d].width == NUM_HALF_LANES) ? 2 * BEATS_PER_FLIT : BEATS_PER_FLIT;

    if (!u_channel.mon_last_hit[d] && hdr.ack_valid) begin
      while (unacked[other].size() > 0 && u_channel.seq_diff(
          int'(hdr.ack), unacked[other][0].seq
      ) >= 0) begin
        sent    = unacked[other].pop_front();
        elapsed = g_cycle - sent.start;
        round_trip_count[other]++;
        round_trip_sum[other] += longint'(elapsed);
        if (elapsed > round_trip_worst[other]) round_trip_worst[other] = elapsed;
      end
    end

    if (hdr.is_data) begin
      if (!newest_known[d] || u_channel.seq_diff(int'(hdr.seq), newest_seq[d]) > 0) begin
        sent.seq   = int'(hdr.seq);
        sent.start = g_cycle - flit_cycles + 1;
        unacked[d].push_back(sent);
        newest_known[d] = 1'b1;
        newest_seq[d]   = int'(hdr.seq);
      end
    end
  endfunction

  function automatic void round_trip_report(input string label);
    for (int d = 0; d < 2; d++) begin
      tb_check(round_trip_count[d] > 0, $sformatf("dir %0d: no acked data flit was timed", d));
      $display(
          "RESULT round_trip %s dir %0d mean %0.1f worst %0d cycles over %0d flits", label, d,
          real'(round_trip_sum[d]) / real'((round_trip_count[d] > 0) ? round_trip_count[d] : 1),
          round_trip_worst[d], round_trip_count[d]);
    end
  endfunction

  function automatic void clear_flit_state();
    round_trip_clear();
    for (int d = 0; d < 2; d++) begin
      u_channel.monitor_clear(d);
      env.slots[d].seq_known = 1'b0;
      for (int p = 0; p < 3; p++) env.slots[d].remaining[p] = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_link_up();
    longint start;
    start = g_cycle;
    while (!(env.st[0].link_up && env.st[1].link_up)) begin
      @(posedge clk);
      if (g_cycle - start > longint'(cfg.train_limit) + 20_000) begin
        env.report();
        $fatal(1, "link not up %0d cycles after reset (die A %0b, die B %0b)", g_cycle - start,
               env.st[0].link_up, env.st[1].link_up);
      end
    end
  endtask

  task automatic axi_gen(input int d, input int unsigned count, input int unsigned depth);
    for (int unsigned i = 0; i < count && !gen_stop; i++) begin
      while (env.master[d].queued() >= depth && !gen_stop) @(posedge clk);
      env.master[d].push(env.master[d].make());
    end
  endtask

  // Each class has its own backlog, so a class held at its credits never
  // holds back the generation of the others.
  task automatic msg_gen(input int d, input int unsigned count);
    int choices[$];
    for (int unsigned i = 0; i < count && !gen_stop; i++) begin
      choices.delete();
      while (choices.size() == 0 && !gen_stop) begin
        for (int c = 0; c < 4; c++) if (env.msg[d].tx_q[c].size() < 8) choices.push_back(c);
        if (choices.size() == 0) @(posedge clk);
      end
      if (choices.size() > 0) env.msg[d].push(2'(choices[$urandom_range(choices.size()-1)]));
    end
  endtask

  task automatic stream_gen(input int d, input int unsigned count);
    for (int unsigned i = 0; i < count && !gen_stop; i++) begin
      while (env.stream[d].queued() >= 3 && !gen_stop) @(posedge clk);
      env.stream[d].push(env.stream[d].make());
    end
  endtask

  task automatic traffic(input int unsigned axi_count, input int unsigned msg_count,
                         input int unsigned frame_count);
    fork
      axi_gen(0, axi_count, 6);
      axi_gen(1, axi_count, 6);
      msg_gen(0, msg_count);
      msg_gen(1, msg_count);
      stream_gen(0, frame_count);
      stream_gen(1, frame_count);
    join
  endtask

  task automatic wait_idle(input longint limit);
    longint      start;
    int unsigned quiet;
    start = g_cycle;
    quiet = 0;
    while (quiet < 200 && g_cycle - start < limit) begin
      @(posedge clk);
      quiet = env.busy() ? 0 : quiet + 1;
    end
    tb_check(quiet >= 200, $sformatf(
             "traffic still pending %0d cycles after the last request", limit));
  endtask

  // A write and a read presented in the first cycle after the next reset
  function automatic void queue_first_cycle_access(input int d);
    hsd_tb_axi_txn t;
    t = env.master[d].make(1'b1, 1'b1);
    env.master[d].push_first(t);
    t = env.master[d].make(1'b1, 1'b0);
    env.master[d].push_first(t);
  endfunction

  // ID read whose setup phase follows the first edge that samples reset high
  function automatic void arm_first_read(input int d);
    hsd_tb_apb_op op;
    op = new(1'b0, REG_ID, ID_VALUE);
    env.apb[d].first_ops.push_back(op);
    env.apb[d].first_armed = 1'b1;
  endfunction

  function automatic void check_first_cycle_access(input int d);
    int unsigned count = 0;
    for (int i = 0; i < env.master[d].first_cycle.size(); i++) begin
      hsd_tb_axi_txn t = env.master[d].first_cycle[i];
      tb_check(t.accepted && t.slverr_expected, $sformatf(
               "die %0d: %s presented in the first cycle after reset was %s",
               d,
               t.describe(),
               t.accepted ? "accepted after link-up" : "not accepted before link-up"
               ));
      count++;
    end
    tb_check(count >= 2, $sformatf("die %0d: only %0d first-cycle accesses were made", d, count));
  endfunction

  // Saturation settings: no back-pressure from the fabric
  function automatic void saturate();
    cfg.saturate         = 1'b1;
    cfg.bready_percent   = 100;
    cfg.rready_percent   = 100;
    cfg.slave_ready_pct  = 100;
    cfg.slave_latency    = 4;
    cfg.msg_gap_percent  = 0;
    cfg.msg_rx_buffer    = 32;
    cfg.msg_return_delay = 2;
    cfg.st_pause_percent = 0;
    cfg.st_ready_pct     = 100;
    cfg.st_max_beats     = 64;
    cfg.error_percent    = 0;
    cfg.w_first_percent  = 0;
    cfg.aw_lead_max      = 0;
  endfunction

  // User bytes delivered in direction d so far
  function automatic longint unsigned user_bytes(input int d);
    return env.msg_model[d].bytes + env.st_model[d].bytes + 64 * env.slave[1-d].w_beats +
           64 * env.master[1-d].r_beats_total;
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  task automatic read_reg(input int d, input logic [15:0] addr, output logic [31:0] data);
    bit error;
    env.apb[d].read(addr, data, error);
    tb_check(!error, $sformatf("die %0d: APB read of %h ended in PSLVERR", d, addr));
  endtask

  task automatic check_registers();
    logic [31:0] data;
    bit          error;
    for (int d = 0; d < 2; d++) begin
      read_reg(d, REG_ID, data);
      tb_check(data == ID_VALUE, $sformatf("die %0d: ID reads %h", d, data));
      read_reg(d, REG_VERSION, data);
      tb_check(data == VERSION_VALUE, $sformatf("die %0d: VERSION reads %h", d, data));
      read_reg(d, REG_LINK_STATUS, data);
      tb_check(data[3:0] == 4'(LT_ACTIVE) && data[4], $sformatf(
               "die %0d: LINK_STATUS reads %h with the link up", d, data));
      env.apb[d].read(REG_UNMAPPED, data, error);
      tb_check(error && data == '0, $sformatf(
               "die %0d: unmapped read gave error %b data %h", d, error, data));
      env.apb[d].write(REG_ID, 32'hFFFF_FFFF, error);
      tb_check(error, $sformatf("die %0d: write to ID was not refused", d));
      read_reg(d, REMOTE_WINDOW | REG_ID, data);
      tb_check(data == ID_VALUE, $sformatf("die %0d: partner ID reads %h", d, data));
    end
  endtask

  // Every transmit credit is back once the link is quiet
  task automatic check_credits_at_rest();
    logic [31:0] data;
    int unsigned pool[7];
    pool = '{POOL_AXI_WR, POOL_AXI_RD, POOL_MSG, POOL_MSG, POOL_MSG, POOL_MSG, POOL_STREAM};
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < 7; c++) begin
        read_reg(d, REG_CRED_AVAIL0 + 16'(4 * c), data);
        tb_check(int'(data[12:0]) == pool[c], $sformatf(
                 "die %0d: CRED_AVAIL%0d reads %0d at rest, pool %0d", d, c, data[12:0], pool[c]));
      end
      for (int c = 0; c < 4; c++) begin
        tb_check(env.msg[d].tx_credits[c] == MSG_INGRESS_CREDITS, $sformatf(
                 "die %0d: fabric holds %0d class %0d ingress credits at rest, expected %0d",
                 d,
                 env.msg[d].tx_credits[c],
                 c,
                 MSG_INGRESS_CREDITS
                 ));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_basic();
    wait_link_up();
    env.watch_stall = 1'b1;
    fork
      traffic(cfg.axi_count, cfg.msg_count, cfg.frame_count);
      check_registers();
    join
  endtask

  // Software retrain under traffic: only back-pressure, nothing lost
  task automatic test_retrain();
    logic        [31:0] data;
    bit                 error;
    int unsigned        falls;
    wait_link_up();
    env.watch_stall = 1'b1;
    fork
      traffic(1_000_000, 1_000_000, 1_000_000);
      begin
        wait_cycles(3_000);
        falls = env.st[0].link_falls;
        read_reg(0, REG_RETRAIN, data);
        env.apb[0].write(REG_CTRL, sel_ctrl(0) | CTRL_SW_RETRAIN, error);
        tb_check(!error, "CTRL write refused");
        while (env.st[0].link_falls == falls && g_cycle < cfg.max_cycles) @(posedge clk);
        wait_link_up();
        read_reg(0, REG_RETRAIN, data);
        tb_check(data >= 1, $sformatf("RETRAIN counter reads %0d after a software retrain", data));
        for (int d = 0; d < 2; d++) begin
          read_reg(d, REG_LINK_DOWN, data);
          tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after a retrain", d, data));
        end
        wait_cycles(4_000);
        gen_stop = 1'b1;
      end
    join
  endtask

  task automatic axi_directed(input int d);
    hsd_tb_axi_txn t;
    int unsigned   lens[$];
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < 3; b++) begin
        for (int s = 0; s <= 6; s++) begin
          case (b)
            0: lens = '{0, 1, 7, 15};
            1: lens = '{0, 1, 15, 63, 4096 / (1 << s) - 1};
            default: lens = '{1, 3, 7, 15};
          endcase
          foreach (lens[i]) begin
            if (lens[i] > 255) continue;
            while (env.master[d].queued() >= 6) @(posedge clk);
            t = env.master[d].make_shape(w, b, s, int'(lens[i]), 0);
            env.master[d].push(t);
          end
        end
      end
    end

    // Narrow reads of 256 beats, mixed with short ones
    for (int s = 0; s <= 4; s++) begin
      for (int k = 0; k < 3; k++) begin
        while (env.master[d].queued() >= 6) @(posedge clk);
        t = env.master[d].make_shape(0, int'(AXI_INCR), s, 255, 0);
        env.master[d].push(t);
        t = env.master[d].make_shape(0, -1, -1, $urandom_range(3), -1);
        env.master[d].push(t);
      end
    end
  endtask

  task automatic test_axi_bursts();
    wait_link_up();
    env.watch_stall = 1'b1;
    fork
      axi_directed(0);
      axi_directed(1);
    join
  endtask

  task automatic test_axi_order();
    cfg.one_write_slave = 1'b1;
    cfg.w_first_percent = 40;
    cfg.aw_lead_max     = 48;
    cfg.write_percent   = 70;
    wait_link_up();
    env.watch_stall = 1'b1;
    fork
      axi_gen(0, cfg.axi_count, 12);
      axi_gen(1, cfg.axi_count, 12);
    join
  endtask

  // Saturated stream and messages with single-beat AXI accesses between them
  task automatic test_axi_latency();
    hsd_tb_axi_txn t;
    saturate();
    wait_link_up();
    env.watch_stall = 1'b1;
    fork
      msg_gen(0, 1_000_000);
      msg_gen(1, 1_000_000);
      stream_gen(0, 1_000_000);
      stream_gen(1, 1_000_000);
      begin
        for (int i = 0; i < 40; i++) begin
          wait_cycles($urandom_range(600, 200));
          for (int d = 0; d < 2; d++) begin
            t = env.master[d].make_shape(i % 2, -1, -1, 0, 0);
            env.master[d].push(t);
          end
        end
        wait_cycles(2_000);
        gen_stop = 1'b1;
      end
    join
    for (int d = 0; d < 2; d++) begin
      tb_check(env.master[d].writes_done + env.master[d].reads_done == 40, $sformatf(
               "die %0d: %0d of 40 single-beat accesses completed",
               d,
               env.master[d].writes_done + env.master[d].reads_done
               ));
      tb_check(env.master[d].max_latency <= longint'(cfg.latency_bound), $sformatf(
               "die %0d: AXI response took %0d cycles, bound %0d",
               d,
               env.master[d].max_latency,
               cfg.latency_bound
               ));
      $display("RESULT axi_latency die %0d worst %0d cycles (bound %0d)", d,
               env.master[d].max_latency, cfg.latency_bound);
    end
  endtask

  // One class held at its fabric credits while the others keep flowing
  task automatic test_msg_block();
    int          blocked;
    int unsigned start_count[4];
    cfg.msg_rx_buffer = 6;
    wait_link_up();
    env.watch_stall = 1'b1;
    blocked = (cfg.msg_block_class >= 0) ? cfg.msg_block_class : int'($urandom_range(3));
    fork
      msg_gen(0, cfg.msg_count);
      msg_gen(1, cfg.msg_count);
      begin
        wait_cycles(500);
        for (int d = 0; d < 2; d++) env.msg[d].blocked[blocked] = 1'b1;
        for (int c = 0; c < 4; c++) start_count[c] = env.msg[1].received_count[c];
        wait_cycles(4_000);
        for (int c = 0; c < 4; c++) begin
          if (c == blocked) continue;
          tb_check(env.msg[1].received_count[c] - start_count[c] >= 20, $sformatf(
                   "class %0d delivered %0d messages while class %0d was blocked",
                   c,
                   env.msg[1].received_count[c] - start_count[c],
                   blocked
                   ));
        end
        for (int d = 0; d < 2; d++) env.msg[d].blocked[blocked] = 1'b0;
        wait_cycles(2_000);
        gen_stop = 1'b1;
      end
    join
  endtask

  task automatic test_stream_keep();
    cfg.st_max_beats = 24;
    wait_link_up();
    env.watch_stall = 1'b1;
    fork
      stream_gen(0, cfg.frame_count);
      stream_gen(1, cfg.frame_count);
    join
  endtask

  // Reset of one die under traffic in both directions
  task automatic test_reset(input int die);
    int                 partner;
    int unsigned        falls;
    logic        [31:0] data;
    partner = 1 - die;
    wait_link_up();
    env.watch_stall = 1'b1;
    loss_start();
    fork
      traffic(1_000_000, 1_000_000, 1_000_000);
      begin
        wait_cycles(3_000);
        if ($test$plusargs("SLOW_FABRIC")) loss_slow_fabric(1'b1);
        falls = env.st[partner].link_falls;
        env.start_reset(die, 32);
        while (env.st[die].rst_pre) @(posedge clk);
        queue_first_cycle_access(die);
        arm_first_read(die);
        while (!env.st[die].rst_pre) @(posedge clk);
        wait_cycles(8);
        tb_check(env.apb[die].first_done, "no APB access in the first cycle after reset");
        wait_link_up();
        if ($test$plusargs("SLOW_FABRIC")) loss_slow_fabric(1'b0);
        read_reg(partner, REG_LINK_DOWN, data);
        tb_check(data >= 1, $sformatf(
                 "die %0d: LINK_DOWN reads %0d after the partner's reset", partner, data));
        for (int d = 0; d < 2; d++) begin
          read_reg(d, REG_AXI_DISCARD, data);
          $display("die %0d: AXI_DISCARD %0d", d, data);
          read_reg(d, REG_MSG_DISCARD, data);
          $display("die %0d: MSG_DISCARD %0d", d, data);
          read_reg(d, REG_ST_DISCARD, data);
          $display("die %0d: STREAM_DISCARD %0d", d, data);
        end
        tb_check(env.st[partner].link_falls >= env.partner_falls_at_reset[die], $sformatf(
                 "die %0d never saw the link go down after die %0d was reset", partner, die));
        check_first_cycle_access(die);
        wait_cycles(6_000);
        gen_stop = 1'b1;
      end
    join
  endtask

  // Saturated traffic: slot use and user-data rate
  task automatic measure(input int unsigned cycles, output longint unsigned bytes[2],
                         output longint unsigned used[2], output longint unsigned flits[2]);
    longint unsigned start[2];
    for (int d = 0; d < 2; d++) begin
      start[d] = user_bytes(d);
      env.slots[d].clear();
      env.slots[d].counting = 1'b1;
    end
    wait_cycles(cycles);
    for (int d = 0; d < 2; d++) begin
      env.slots[d].counting = 1'b0;
      bytes[d] = user_bytes(d) - start[d];
      used[d] = env.slots[d].used_slots;
      flits[d] = env.slots[d].data_flits + env.slots[d].null_flits;
    end
  endtask

  task automatic saturate_traffic();
    fork
      axi_gen(0, 100_000_000, 8);
      axi_gen(1, 100_000_000, 8);
      msg_gen(0, 100_000_000);
      msg_gen(1, 100_000_000);
      stream_gen(0, 100_000_000);
      stream_gen(1, 100_000_000);
    join
  endtask

  task automatic test_throughput();
    longint unsigned bytes     [2];
    longint unsigned used      [2];
    longint unsigned flits     [2];
    real             slot_rate;
    real             user_rate;
    saturate();
    cfg.write_percent = 50;
    cfg.max_len = 63;
    wait_link_up();
    env.watch_stall = 1'b1;
    fork
      saturate_traffic();
      begin
        wait_cycles(5_000);
        measure(cfg.measure_cycles, bytes, used, flits);
        for (int d = 0; d < 2; d++) begin
          slot_rate = real'(used[d]) / (15.0 * real'(cfg.measure_cycles) / 4.0);
          user_rate = real'(bytes[d]) / real'(cfg.measure_cycles);
          $display(
              "RESULT slot_use dir %0d %0.4f of slot capacity (%0d slots, %0d flits, target 0.97)",
              d, slot_rate, used[d], flits[d]);
          $display("RESULT user_data dir %0d %0.2f bytes per cycle, %0.1f Gb/s", d, user_rate,
                   user_rate * 8.0 * 0.4);
          tb_check(slot_rate >= 0.97, $sformatf("dir %0d: slot use %0.4f below 0.97", d, slot_rate
                   ));
        end
        gen_stop = 1'b1;
      end
    join
  endtask

  // --------------------------------------------------------------------------
  // Lane maps
  // --------------------------------------------------------------------------
  function automatic void expected_map(input phy_mask_t good, output int map[NUM_DATA_LANES],
                                       output bit half, output bit ok);
    int next;
    int first;
    int last;
    foreach (map[i]) map[i] = 31;
    half = 1'b0;
    ok   = 1'b1;
    next = 0;
    if ($countones(good) >= NUM_DATA_LANES) begin
      first = 0;
      last  = NUM_PHY_LANES - 1;
    end else if ($countones(good[8:0]) >= NUM_HALF_LANES) begin
      half  = 1'b1;
      first = 0;
      last  = 8;
    end else if ($countones(good[17:9]) >= NUM_HALF_LANES) begin
      half  = 1'b1;
      first = 9;
      last  = 17;
    end else begin
      ok = 1'b0;
      return;
    end
    for (int p = first; p <= last; p++) begin
      if (good[p] && next < (half ? NUM_HALF_LANES : NUM_DATA_LANES)) map[next++] = p;
    end
  endfunction

  // Map and width of each direction as read from both of its ends
  task automatic check_lane_maps(input phy_mask_t good[2]);
    int          map     [NUM_DATA_LANES];
    bit          half;
    bit          ok;
    logic [31:0] data;
    logic [15:0] map_reg;
    for (int dir = 0; dir < 2; dir++) begin
      expected_map(good[dir], map, half, ok);
      tb_check(ok, $sformatf("dir %0d: good lanes %b give no map", dir, good[dir]));
      for (int side = 0; side < 2; side++) begin
        map_reg = (side == 0) ? REG_TX_MAP0 : REG_RX_MAP0;
        for (int n = 0; n < 4; n++) begin
          read_reg(side == 0 ? dir : 1 - dir, map_reg + 16'(4 * n), data);
          for (int k = 0; k < 4; k++) begin
            tb_check(int'(data[8*k+:5]) == map[4*n+k], $sformatf(
                     "dir %0d: %s map of logical lane %0d is %0d, expected %0d",
                     dir,
                     side == 0 ? "transmit" : "receive",
                     4 * n + k,
                     data[8*k+:5],
                     map[4*n+k]
                     ));
            tb_check(data[8*k+5] == 1'b0, $sformatf(
                     "dir %0d: MODULE of logical lane %0d is 1 in the single-module build",
                     dir,
                     4 * n + k
                     ));
          end
        end
      end
      check_width_regs(dir, half, 1'b0);
      read_reg(dir, REG_LINK_STATUS, data);
      tb_check(data[5] == half, $sformatf(
               "dir %0d: TX_HALF reads %0b, expected %0b", dir, data[5], half));
      read_reg(1 - dir, REG_LINK_STATUS, data);
      tb_check(data[6] == half, $sformatf(
               "dir %0d: RX_HALF reads %0b, expected %0b", dir, data[6], half));
      $display("RESULT width dir %0d %0d lanes (good lanes %b)", dir,
               half ? NUM_HALF_LANES : NUM_DATA_LANES, good[dir]);
    end
  endtask

  // LINK_WIDTH of both ends of a direction, and the bonded link registers
  // that read zero in the single-module build
  task automatic check_width_regs(input int dir, input bit half, input bit fec);
    logic [31:0] data;
    logic [31:0] lanes;
    lanes = half ? 32'(NUM_HALF_LANES) : 32'(NUM_DATA_LANES);
    read_reg(dir, REG_LINK_WIDTH, data);
    tb_check(
        data[5:0] == lanes[5:0] && data[17:16] == 2'b01 && data[25:24] == 2'd1, $sformatf(
        "dir %0d: transmitter LINK_WIDTH reads %h, expected %0d lanes on module 0", dir, data, lanes
        ));
    tb_check(
        data[31:26] == '0 && data[23:22] == '0 && data[19:18] == '0 && data[15:14] == '0 &&
             data[7:6] == '0,
        $sformatf("dir %0d: LINK_WIDTH reads %h", dir, data));
    read_reg(1 - dir, REG_LINK_WIDTH, data);
    tb_check(
        data[13:8] == lanes[5:0] && data[21:20] == 2'b01 && data[25:24] == 2'd1, $sformatf(
        "dir %0d: receiver LINK_WIDTH reads %h, expected %0d lanes on module 0", dir, data, lanes));
    for (int side = 0; side < 2 && dir == 0; side++) begin
      read_reg(side, REG_MODULE_SKEW, data);
      tb_check(data == '0, $sformatf("die %0d: MODULE_SKEW reads %h", side, data));
      read_reg(side, REG_FEC_PARITY1, data);
      tb_check(data == '0, $sformatf("die %0d: FEC_PARITY1 reads %h with FEC %0b", side, data, fec
               ));
      for (int n = 0; n < 4; n++) begin
        read_reg(side, REG_TX_MAP4 + 16'(4 * n), data);
        tb_check(data == '0, $sformatf("die %0d: TX_MAP%0d reads %h", side, 4 + n, data));
        read_reg(side, REG_RX_MAP4 + 16'(4 * n), data);
        tb_check(data == '0, $sformatf("die %0d: RX_MAP%0d reads %h", side, 4 + n, data));
      end
    end
  endtask

  task automatic wait_configured();
    while (!u_channel.configured) @(posedge clk);
  endtask

  // Polls the training state of die d until it is, or is not, active
  task automatic wait_state(input int d, input bit active, input longint limit, output bit reached,
                            output logic [31:0] data);
    longint start;
    start   = g_cycle;
    reached = 1'b0;
    while (!reached && g_cycle - start < limit) begin
      read_reg(d, REG_LINK_STATUS, data);
      reached = ((data[3:0] == 4'(LT_ACTIVE)) == active);
      if (!reached) wait_cycles(16);
    end
  endtask

  // --------------------------------------------------------------------------
  // Width, round trip and lane repair
  // --------------------------------------------------------------------------
  task automatic test_round_trip();
    phy_mask_t good[2];
    good = '{default: '1};
    wait_link_up();
    env.watch_stall = 1'b1;
    check_lane_maps(good);
    round_trip_clear();
    round_trip_on = 1'b1;
    traffic(cfg.axi_count, cfg.msg_count, cfg.frame_count);
    round_trip_on = 1'b0;
    round_trip_report("full_width");
  endtask

  // Three lanes of each direction dead from the start. Direction A to B keeps
  // 8 good lanes among 0 to 8, while B to A keeps only 6 there and falls back
  // to lanes 9 to 17.
  task automatic test_half_width();
    int        dead[2] [3];
    phy_mask_t good[2];
    dead = '{'{2, 9, 15}, '{0, 3, 5}};
    good = '{default: '1};
    wait_configured();
    for (int dir = 0; dir < 2; dir++) begin
      for (int i = 0; i < 3; i++) begin
        u_channel.set_lane_dead(dir, dead[dir][i]);
        good[dir][dead[dir][i]] = 1'b0;
      end
    end
    wait_link_up();
    env.watch_stall = 1'b1;
    check_lane_maps(good);
    round_trip_clear();
    round_trip_on = 1'b1;
    traffic(cfg.axi_count, cfg.msg_count, cfg.frame_count);
    round_trip_on = 1'b0;
    round_trip_report("half_width");
  endtask

  // A lane of direction A to B dies under saturated traffic and is repaired
  // by a retrain, without a link-down
  task automatic kill_lane(input int lane, inout phy_mask_t good[2]);
    logic   [31:0] data;
    bit            reached;
    longint        died;
    u_channel.set_lane_dead(0, lane);
    good[0][lane] = 1'b0;
    died = g_cycle;
    tb_note($sformatf("lane %0d of direction A to B dead", lane));

    wait_state(1, 1'b0, 20_000, reached, data);
    tb_check(reached, "die 1 did not leave the active state after losing a lane");
    if (reached) begin
      $display("RESULT lane_loss_detect %0d cycles", g_cycle - died);
      tb_check(data[4], $sformatf("die 1: LINK_STATUS reads %h in the retrain, LINK_UP low", data));
      wait_state(1, 1'b1, 150_000, reached, data);
      tb_check(reached, "die 1 did not return to the active state after the retrain");
      $display("RESULT lane_repair %0d cycles from lane death to active", g_cycle - died);
    end
    wait_cycles(1_000);
    check_lane_maps(good);
  endtask

  task automatic test_lane_death();
    phy_mask_t              good [2];
    logic            [31:0] data;
    longint unsigned        bytes[2];
    good = '{default: '1};
    saturate();
    cfg.max_len = 63;
    wait_link_up();
    env.watch_stall = 1'b1;
    check_lane_maps(good);
    for (int d = 0; d < 2; d++) begin
      read_reg(d, REG_RETRAIN, data);
      read_reg(d, REG_LINK_DOWN, data);
    end
    fork
      saturate_traffic();
      begin
        wait_cycles(5_000);
        kill_lane(cfg.dead_lane, good);
        if (cfg.second_dead_lane >= 0) begin
          wait_cycles(2_000);
          kill_lane(cfg.second_dead_lane, good);
        end
        for (int d = 0; d < 2; d++) begin
          read_reg(d, REG_RETRAIN, data);
          $display("RESULT retrains die %0d %0d", d, data);
          tb_check(data >= 1, $sformatf("die %0d: RETRAIN reads %0d after a lane died", d, data));
          read_reg(d, REG_LINK_DOWN, data);
          tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after a lane repair", d, data
                   ));
          bytes[d] = user_bytes(d);
        end

        wait_cycles(5_000);
        for (int d = 0; d < 2; d++) begin
          tb_check(user_bytes(d) > bytes[d], $sformatf(
                   "dir %0d: nothing delivered in 5,000 cycles after the repair", d));
          tb_check(u_channel.mon_replays[d] > 0, $sformatf(
                   "dir %0d: no replay seen on the wire after the retrain", d));
        end
        gen_stop = 1'b1;
      end
    join
  endtask

  `include "hsd_tb_tests_ctl.svh"
  `include "hsd_tb_tests_move.svh"
  `include "hsd_tb_tests_link.svh"
  `include "hsd_tb_tests_edge.svh"
  `include "hsd_tb_tests_sel.svh"
  `include "hsd_tb_tests_goodput.svh"
  `include "hsd_tb_tests_idle.svh"
  `include "hsd_tb_tests_entry.svh"
  `include "hsd_tb_tests_hold.svh"
  `include "hsd_tb_tests_fec.svh"
  `include "hsd_tb_tests_fec_targets.svh"
  `include "hsd_tb_tests_skew.svh"
  `include "hsd_tb_tests_drift.svh"

  // --------------------------------------------------------------------------
  // Flit errors, a CRC burst and a lost sideband response
  // --------------------------------------------------------------------------
  // Waits for the flit monitor to finish a data flit numbered seq
  task automatic wait_data_flit(input int dir, input int seq);
    longint unsigned seen;
    flit_hdr_t       hdr;
    do begin
      seen = u_channel.mon_flits[dir];
      while (u_channel.mon_flits[dir] == seen) @(posedge clk);
      hdr = flit_hdr_t'(u_channel.mon_last_flit[dir][8*240+:32]);
    end while (!(hdr.is_data && int'(hdr.seq) == seq));
  endtask

  // About 23 flipped bits over the next 4 cycles, enough to break one flit
  task automatic corrupt_next_flit(input int dir);
    u_channel.set_ber(dir, 0.01);
    wait_cycles(4);
    u_channel.set_ber(dir, 0.0);
  endtask

  // Random flit errors at the plusarg's rate, then flits broken just before
  // number 255 so that each replay runs across the wrap, with a second error
  // in each replay. A burst of errors then forces a retrain, and last a remote
  // read loses its response frame, so the request is resent and answered again.
  task automatic test_replay_errors();
    logic            [31:0] data;
    bit                     reached;
    longint unsigned        replays;
    saturate();
    cfg.max_len = 63;
    wait_link_up();
    env.watch_stall = 1'b1;
    for (int d = 0; d < 2; d++) begin
      read_reg(d, REG_REPLAY, data);
      read_reg(d, SEL_COUNTER_ADDR[SEL_CNT_RETRANSMIT], data);
      read_reg(d, REG_RETRAIN, data);
    end
    fork
      saturate_traffic();
      begin
        wait_cycles(2_000);
        for (int d = 0; d < 2; d++) u_channel.set_flit_error_rate(d, cfg.flit_error_rate);
        wait_cycles(cfg.measure_cycles);
        for (int d = 0; d < 2; d++) u_channel.set_flit_error_rate(d, 0.0);

        for (int round = 0; round < 4; round++) begin
          for (int dir = 0; dir < 2; dir++) begin
            wait_data_flit(dir, 250);
            replays = u_channel.mon_replays[dir];
            corrupt_next_flit(dir);
            while (u_channel.mon_replays[dir] == replays) @(posedge clk);
            corrupt_next_flit(dir);
          end
        end
        wait_cycles(2_000);

        // A broken flit is resent by a replay, or by a retransmission in selective mode
        for (int d = 0; d < 2; d++) begin
          read_reg(d, REG_REPLAY, data);
          $display("RESULT replays die %0d %0d", d, data);
          replays = data;
          read_reg(d, SEL_COUNTER_ADDR[SEL_CNT_RETRANSMIT], data);
          $display("RESULT retransmissions die %0d %0d", d, data);
          replays += data;
          tb_check(replays >= 4, $sformatf(
                   "die %0d: %0d replays and retransmissions for 8 broken flits", d, replays));
        end

        u_channel.set_flit_error_rate(0, 0.2);
        wait_state(1, 1'b0, 20_000, reached, data);
        u_channel.set_flit_error_rate(0, 0.0);
        tb_check(reached, "die 1 did not retrain under a burst of flit errors");
        wait_link_up();
        wait_cycles(2_000);
        for (int d = 0; d < 2; d++) begin
          read_reg(d, REG_RETRAIN, data);
          $display("RESULT retrains die %0d %0d", d, data);
          tb_check(data >= 1, $sformatf("die %0d: no retrain after the error burst", d));
          read_reg(d, REG_LINK_DOWN, data);
          tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after the retrain", d, data));
        end

        u_channel.corrupt_sideband(1, 1);
        read_reg(0, REMOTE_WINDOW | REG_ID, data);
        tb_check(data == ID_VALUE, $sformatf("partner ID reads %h after a lost response", data));
        read_reg(0, REG_SB_RETRY, data);
        tb_check(data >= 1, $sformatf("SB_RETRY reads %0d after a lost response", data));
        wait_cycles(2_000);
        gen_stop = 1'b1;
      end
    join
  endtask

  // --------------------------------------------------------------------------
  // Drift to the end of the code range under traffic
  // --------------------------------------------------------------------------
  // Lane 3 of direction A to B gets an eye 40 codes wide with copies centred
  // at codes 30 and 94. Training takes the copy at 94, whose upper edge is
  // about 12 codes from the range end, and the eye then drifts up by one
  // code per 2,048 cycles until the lane moves to the copy 64 codes lower.
  // The drift then stops, because at four times the specified rate the data
  // code falls behind the eye.
  task automatic test_drift_retrain();
    logic   [31:0] data;
    longint        start;
    int            moves [NUM_PHY_LANES];
    int            fails [NUM_PHY_LANES];
    wait_configured();
    u_channel.set_eye(0, 3, 30, 40);
    wait_link_up();
    env.watch_stall = 1'b1;
    for (int d = 0; d < 2; d++) begin
      link_clear_counters(d);
      move_read(d, moves, fails);
    end
    move_clear();
    move_watch = 1'b1;
    fork
      traffic(1_000_000, 1_000_000, 1_000_000);
      begin
        wait_cycles(2_000);
        u_channel.set_drift(0, 3, 2_048, 1);
        start = g_cycle;
        while (move_down[0][3] == 0 && env.st[1].link_up && g_cycle - start < 80_000) begin
          @(posedge clk);
        end
        u_channel.set_drift(0, 3, 0, 0);
        tb_check(move_down[0][3] == 1,
                 "lane 3 did not move with its eye drifting to the range end");
        $display("RESULT drift_retrain: lane 3 moved %0d cycles after the drift started",
                 g_cycle - start);
        wait_cycles(4_000);
        move_watch = 1'b0;
        move_read(1, moves, fails);
        tb_check(moves[3] == 1 && fails[3] == 0, $sformatf(
                 "die 1 lane 3: LANE_MOVE reads %0d moves and %0d failed", moves[3], fails[3]));
        for (int d = 0; d < 2; d++) begin
          read_reg(d, REG_RETRAIN, data);
          tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d after the move", d, data));
          read_reg(d, REG_LINK_DOWN, data);
          tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after the drift", d, data));
          read_reg(d, REG_CRC_ERR, data);
          $display("RESULT crc_errors die %0d %0d", d, data);
          tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d after the move", d, data));
        end
        gen_stop = 1'b1;
      end
    join
  endtask

  // ==========================================================================
  // Test plan cover points
  // ==========================================================================

  // Every point is judged from the die ports, the channel model, the
  // testbench models or register reads over APB, never from signals inside
  // the dies.

  // ----------------------------------------------------------------------------
  // Event numbers
  // ----------------------------------------------------------------------------
  localparam int CP_SEQ_WRAP_IN_REPLAY = 0;
  localparam int CP_NAK_DURING_REPLAY = 1;
  localparam int CP_LANE_REPAIR_NO_LOSS = 2;
  localparam int CP_COMMA_OFFSET_31 = 3;
  localparam int CP_EYE_NEAR_CODE_0 = 4;
  localparam int CP_EYE_NEAR_CODE_127 = 5;
  localparam int CP_CORRUPT_CREDIT_FLIT = 6;
  localparam int CP_STATE_FIRST = 7;  // nine training states
  localparam int CP_RETRAIN_LANE_LOSS = 16;
  localparam int CP_CAUSE_FIRST = 17;  // eight RETRAIN_CAUSE values
  localparam int CP_MAP_FULL = 25;
  localparam int CP_MAP_ONE_REPAIRED = 26;
  localparam int CP_MAP_TWO_REPAIRED = 27;
  localparam int CP_MAP_LOWER_HALF = 28;
  localparam int CP_MAP_UPPER_HALF = 29;
  localparam int CP_AXI_FIRST = 30;  // burst type x AxSIZE, 21 points
  localparam int CP_AXI_INCR_4KB = 51;
  localparam int CP_MSG_BLOCKED_FIRST = 52;  // four message classes
  localparam int CP_STREAM_ABORT = 56;
  localparam int CP_SB_RETRY = 57;
  localparam int CP_SB_CACHE_RESPONSE = 58;
  localparam int CP_CAUSE_MOVE_FAIL = 59;
  localparam int CP_CAUSE_IDLE_EXIT = 60;
  localparam int CP_IDLE_TX_ENTRY = 61;
  localparam int CP_IDLE_RX_ENTRY_FLIT = 62;
  localparam int CP_IDLE_RX_ENTRY_INVALID = 63;
  localparam int CP_IDLE_EXIT_FIRST = 64;  // six PM_STATUS.EXIT_CAUSE values
  localparam int CP_IDLE_REFRESH = 70;
  localparam int CP_IDLE_FALSE_WAKE = 71;
  localparam int CP_IDLE_FAIL_OFFSET = 72;
  localparam int CP_IDLE_FAIL_TIMEOUT = 73;
  localparam int CP_IDLE_EXIT_HOLD_FIRST = 74;  // EXIT_CAUSE HOLD read from each die
  localparam int CP_IDLE_PARTNER_HOLD = 76;
  localparam int CP_IDLE_HOLD_BLOCKS = 77;
  localparam int CP_FEC_CORRECTED = 78;
  localparam int CP_FEC_UNCORRECTABLE = 79;
  localparam int CP_FEC_MAP_FULL_FEC = 80;
  localparam int CP_FEC_MAP_HALF_FEC_8 = 81;
  localparam int CP_FEC_MAP_HALF_FEC_17 = 82;
  localparam int CP_FEC_MAP_FULL = 83;
  localparam int CP_FEC_MAP_HALF = 84;
  localparam int CP_FEC_MODE_CHANGE = 85;
  localparam int CP_COUNT = 86;

  localparam int CP_BLOCKED_CYCLES = 1_000;
  localparam int CP_SB_QUIET_CYCLES = 32;

  // A failed exit retrains within 16 x 15 + 64 cycles of the wake at the
  // longest exit, plus the registers on the way to o_link_up
  localparam int CP_EXIT_FAIL_WINDOW = 16 * 15 + PM_FRAME_MARGIN + 16;
  localparam int CP_FAIL_NONE = 0;
  localparam int CP_FAIL_TIMEOUT = 1;
  localparam int CP_FAIL_OFFSET = 2;

  // A flit on the wire reaches its receiver within the lane delay at the
  // largest skew and a register, and electrical idle falls this many cycles
  // after the power unit leaves IDLE. A hold that blocks an entry is counted
  // once the quiet run has passed the entry time by the receive pipeline.
  localparam int CP_HOLD_ARRIVAL = 10 + 7;
  localparam int CP_HOLD_PIPE = 64;
  localparam int CP_MON_FLIT = 1;
  localparam int CP_MON_IDLE = 2;

  logic [CP_COUNT-1:0] cover_event;

  // Comma offset of each lane at the start of its direction's flit stream
  int cov_comma_offset[2][NUM_PHY_LANES];

  // ----------------------------------------------------------------------------
  // Cover properties, one per plan item
  // ----------------------------------------------------------------------------
  cp_seq_wrap_in_replay :
  cover property (@(posedge clk) cover_event[CP_SEQ_WRAP_IN_REPLAY]);
  cp_nak_during_replay :
  cover property (@(posedge clk) cover_event[CP_NAK_DURING_REPLAY]);
  cp_lane_repair_no_loss :
  cover property (@(posedge clk) cover_event[CP_LANE_REPAIR_NO_LOSS]);
  cp_comma_offset_31 :
  cover property (@(posedge clk) cover_event[CP_COMMA_OFFSET_31]);
  cp_eye_near_code_0 :
  cover property (@(posedge clk) cover_event[CP_EYE_NEAR_CODE_0]);
  cp_eye_near_code_127 :
  cover property (@(posedge clk) cover_event[CP_EYE_NEAR_CODE_127]);
  cp_corrupt_credit_flit :
  cover property (@(posedge clk) cover_event[CP_CORRUPT_CREDIT_FLIT]);

  cp_state_reset :
  cover property (@(posedge clk) cover_event[CP_STATE_FIRST+0]);
  cp_state_sb_handshake :
  cover property (@(posedge clk) cover_event[CP_STATE_FIRST+1]);
  cp_state_clock_check :
  cover property (@(posedge clk) cover_event[CP_STATE_FIRST+2]);
  cp_state_dll_training :
  cover property (@(posedge clk) cover_event[CP_STATE_FIRST+3]);
  cp_state_alignment :
  cover property (@(posedge clk) cover_event[CP_STATE_FIRST+4]);
  cp_state_lane_repair :
  cover property (@(posedge clk) cover_event[CP_STATE_FIRST+5]);
  cp_state_param_exchange :
  cover property (@(posedge clk) cover_event[CP_STATE_FIRST+6]);
  cp_state_active :
  cover property (@(posedge clk) cover_event[CP_STATE_FIRST+7]);
  cp_state_retrain :
  cover property (@(posedge clk) cover_event[CP_STATE_FIRST+8]);

  cp_retrain_lane_loss :
  cover property (@(posedge clk) cover_event[CP_RETRAIN_LANE_LOSS]);

  cp_cause_none :
  cover property (@(posedge clk) cover_event[CP_CAUSE_FIRST+CAUSE_NONE]);
  cp_cause_crc_burst :
  cover property (@(posedge clk) cover_event[CP_CAUSE_FIRST+CAUSE_CRC_BURST]);
  cp_cause_lost_lock :
  cover property (@(posedge clk) cover_event[CP_CAUSE_FIRST+CAUSE_LOST_LOCK]);
  cp_cause_eye_edge :
  cover property (@(posedge clk) cover_event[CP_CAUSE_FIRST+CAUSE_EYE_EDGE]);
  cp_cause_replay_timeout :
  cover property (@(posedge clk) cover_event[CP_CAUSE_FIRST+CAUSE_REPLAY_TIMEOUT]);
  cp_cause_no_framing :
  cover property (@(posedge clk) cover_event[CP_CAUSE_FIRST+CAUSE_NO_FRAMING]);
  cp_cause_software :
  cover property (@(posedge clk) cover_event[CP_CAUSE_FIRST+CAUSE_SOFTWARE]);
  cp_cause_partner :
  cover property (@(posedge clk) cover_event[CP_CAUSE_FIRST+CAUSE_PARTNER]);

  cp_map_full :
  cover property (@(posedge clk) cover_event[CP_MAP_FULL]);
  cp_map_one_repaired :
  cover property (@(posedge clk) cover_event[CP_MAP_ONE_REPAIRED]);
  cp_map_two_repaired :
  cover property (@(posedge clk) cover_event[CP_MAP_TWO_REPAIRED]);
  cp_map_lower_half :
  cover property (@(posedge clk) cover_event[CP_MAP_LOWER_HALF]);
  cp_map_upper_half :
  cover property (@(posedge clk) cover_event[CP_MAP_UPPER_HALF]);

  cp_axi_fixed_size0 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+0]);
  cp_axi_fixed_size1 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+1]);
  cp_axi_fixed_size2 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+2]);
  cp_axi_fixed_size3 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+3]);
  cp_axi_fixed_size4 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+4]);
  cp_axi_fixed_size5 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+5]);
  cp_axi_fixed_size6 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+6]);
  cp_axi_incr_size0 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+7]);
  cp_axi_incr_size1 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+8]);
  cp_axi_incr_size2 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+9]);
  cp_axi_incr_size3 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+10]);
  cp_axi_incr_size4 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+11]);
  cp_axi_incr_size5 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+12]);
  cp_axi_incr_size6 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+13]);
  cp_axi_wrap_size0 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+14]);
  cp_axi_wrap_size1 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+15]);
  cp_axi_wrap_size2 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+16]);
  cp_axi_wrap_size3 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+17]);
  cp_axi_wrap_size4 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+18]);
  cp_axi_wrap_size5 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+19]);
  cp_axi_wrap_size6 :
  cover property (@(posedge clk) cover_event[CP_AXI_FIRST+20]);
  cp_axi_incr_4kb :
  cover property (@(posedge clk) cover_event[CP_AXI_INCR_4KB]);

  cp_msg_blocked_class0 :
  cover property (@(posedge clk) cover_event[CP_MSG_BLOCKED_FIRST+0]);
  cp_msg_blocked_class1 :
  cover property (@(posedge clk) cover_event[CP_MSG_BLOCKED_FIRST+1]);
  cp_msg_blocked_class2 :
  cover property (@(posedge clk) cover_event[CP_MSG_BLOCKED_FIRST+2]);
  cp_msg_blocked_class3 :
  cover property (@(posedge clk) cover_event[CP_MSG_BLOCKED_FIRST+3]);
  cp_stream_abort_link_down :
  cover property (@(posedge clk) cover_event[CP_STREAM_ABORT]);
  cp_sb_retry :
  cover property (@(posedge clk) cover_event[CP_SB_RETRY]);
  cp_sb_cache_response :
  cover property (@(posedge clk) cover_event[CP_SB_CACHE_RESPONSE]);
  cp_cause_move_fail :
  cover property (@(posedge clk) cover_event[CP_CAUSE_MOVE_FAIL]);
  cp_cause_idle_exit :
  cover property (@(posedge clk) cover_event[CP_CAUSE_IDLE_EXIT]);

  cp_idle_tx_entry :
  cover property (@(posedge clk) cover_event[CP_IDLE_TX_ENTRY]);
  cp_idle_rx_entry_flit :
  cover property (@(posedge clk) cover_event[CP_IDLE_RX_ENTRY_FLIT]);
  cp_idle_rx_entry_invalid :
  cover property (@(posedge clk) cover_event[CP_IDLE_RX_ENTRY_INVALID]);
  cp_idle_exit_chunk :
  cover property (@(posedge clk) cover_event[CP_IDLE_EXIT_FIRST+0]);
  cp_idle_exit_replay :
  cover property (@(posedge clk) cover_event[CP_IDLE_EXIT_FIRST+1]);
  cp_idle_exit_ack_nak :
  cover property (@(posedge clk) cover_event[CP_IDLE_EXIT_FIRST+2]);
  cp_idle_exit_credit :
  cover property (@(posedge clk) cover_event[CP_IDLE_EXIT_FIRST+3]);
  cp_idle_exit_refresh :
  cover property (@(posedge clk) cover_event[CP_IDLE_EXIT_FIRST+4]);
  cp_idle_exit_software :
  cover property (@(posedge clk) cover_event[CP_IDLE_EXIT_FIRST+5]);
  cp_idle_refresh :
  cover property (@(posedge clk) cover_event[CP_IDLE_REFRESH]);
  cp_idle_false_wake :
  cover property (@(posedge clk) cover_event[CP_IDLE_FALSE_WAKE]);
  cp_idle_fail_offset :
  cover property (@(posedge clk) cover_event[CP_IDLE_FAIL_OFFSET]);
  cp_idle_fail_timeout :
  cover property (@(posedge clk) cover_event[CP_IDLE_FAIL_TIMEOUT]);
  cp_idle_exit_hold_a :
  cover property (@(posedge clk) cover_event[CP_IDLE_EXIT_HOLD_FIRST+0]);
  cp_idle_exit_hold_b :
  cover property (@(posedge clk) cover_event[CP_IDLE_EXIT_HOLD_FIRST+1]);
  cp_idle_partner_hold :
  cover property (@(posedge clk) cover_event[CP_IDLE_PARTNER_HOLD]);
  cp_idle_hold_blocks_entry :
  cover property (@(posedge clk) cover_event[CP_IDLE_HOLD_BLOCKS]);

  cp_fec_corrected :
  cover property (@(posedge clk) cover_event[CP_FEC_CORRECTED]);
  cp_fec_uncorrectable :
  cover property (@(posedge clk) cover_event[CP_FEC_UNCORRECTABLE]);
  cp_fec_map_full_fec :
  cover property (@(posedge clk) cover_event[CP_FEC_MAP_FULL_FEC]);
  cp_fec_map_half_fec_8 :
  cover property (@(posedge clk) cover_event[CP_FEC_MAP_HALF_FEC_8]);
  cp_fec_map_half_fec_17 :
  cover property (@(posedge clk) cover_event[CP_FEC_MAP_HALF_FEC_17]);
  cp_fec_map_full :
  cover property (@(posedge clk) cover_event[CP_FEC_MAP_FULL]);
  cp_fec_map_half :
  cover property (@(posedge clk) cover_event[CP_FEC_MAP_HALF]);
  cp_fec_mode_change :
  cover property (@(posedge clk) cover_event[CP_FEC_MODE_CHANGE]);

  // ----------------------------------------------------------------------------
  // Observer state
  // ----------------------------------------------------------------------------
  // Flits per direction, as decoded by the channel's flit monitor
  longint unsigned        cov_flits        [2];
  longint unsigned        cov_streams      [2];
  bit                     cov_prev_resend  [2];
  int                     cov_prev_seq     [2];

  // Lane loss and repair per direction
  bit                     cov_death_seen   [2];
  int unsigned            cov_death_loss   [2];
  int unsigned            cov_death_resets [2];

  // Training, retrain and sideband per die
  bit                     cov_link_prev    [2];
  bit                     cov_rst_prev     [2];
  bit                     cov_retraining   [2];
  bit                     cov_lane_loss    [2];
  int unsigned            cov_aborts       [2];
  int unsigned            cov_blocked_run  [2] [4];

  logic                   cov_sb_clk_prev  [2];
  logic            [95:0] cov_sb_frame     [2];
  int                     cov_sb_bits      [2];
  int                     cov_sb_quiet     [2];
  logic            [63:0] cov_sb_last_req  [2] [2];
  bit                     cov_sb_req_valid [2] [2];
  bit                     cov_sb_answered  [2] [2];
  bit                     cov_sb_cache_wait[2] [2];

  // Low-power idle: transmit lanes and receive samplers per die, and the
  // IDLE flits of the current entry per direction
  bit                     cov_tx_idle      [2];
  bit                     cov_rx_idle      [2];
  longint                 cov_rx_wake      [2];
  int                     cov_exit_fail    [2];
  int                     cov_idle_intact  [2];
  int                     cov_idle_broken  [2];

  // HOLD per direction: the hold bit of its last flit and of its last clean
  // flit, the cycle by which a partner hold must find the transmitter still
  // idle, and the run of quiet cycles with a hold set. Entry and stay times
  // per die follow the APB writes.
  bit                     cov_hold_own     [2];
  bit                     cov_hold_partner [2];
  longint                 cov_hold_arrival [2];
  int                     cov_hold_run     [2];
  longint                 cov_awake_since  [2];
  int                     cov_entry_time   [2];
  int                     cov_stay         [2];
  int unsigned            cov_hold_resets  [2];

  // FEC mode of the last flit stream per direction, -1 before the first
  int                     cov_fec_mode     [2];
  int unsigned            cov_fec_resets   [2];

  initial begin
    cover_event = '0;
    for (int d = 0; d < 2; d++) begin
      cov_flits[d]        = 0;
      cov_streams[d]      = 0;
      cov_prev_resend[d]  = 1'b0;
      cov_prev_seq[d]     = 0;
      cov_death_seen[d]   = 1'b0;
      cov_death_loss[d]   = 0;
      cov_death_resets[d] = 0;
      cov_link_prev[d]    = 1'b0;
      cov_rst_prev[d]     = 1'b0;
      cov_retraining[d]   = 1'b0;
      cov_lane_loss[d]    = 1'b0;
      cov_aborts[d]       = 0;
      cov_sb_clk_prev[d]  = 1'b0;
      cov_sb_frame[d]     = '0;
      cov_sb_bits[d]      = 0;
      cov_sb_quiet[d]     = 0;
      for (int c = 0; c < 4; c++) cov_blocked_run[d][c] = 0;
      cov_tx_idle[d]      = 1'b0;
      cov_rx_idle[d]      = 1'b0;
      cov_rx_wake[d]      = -1;
      cov_exit_fail[d]    = CP_FAIL_NONE;
      cov_idle_intact[d]  = 0;
      cov_idle_broken[d]  = 0;
      cov_hold_own[d]     = 1'b0;
      cov_hold_partner[d] = 1'b0;
      cov_hold_arrival[d] = -1;
      cov_hold_run[d]     = 0;
      cov_awake_since[d]  = 0;
      cov_entry_time[d]   = PM_ENTRY_DEFAULT;
      cov_stay[d]         = PM_STAY_DEFAULT;
      cov_hold_resets[d]  = 0;
      cov_fec_mode[d]     = -1;
      cov_fec_resets[d]   = 0;
      for (int l = 0; l < NUM_PHY_LANES; l++) cov_comma_offset[d][l] = 0;
      for (int k = 0; k < 2; k++) begin
        cov_sb_last_req[d][k]   = '0;
        cov_sb_req_valid[d][k]  = 1'b0;
        cov_sb_answered[d][k]   = 1'b0;
        cov_sb_cache_wait[d][k] = 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Helpers
  // ----------------------------------------------------------------------------
  // Direction whose receiver is die d
  function automatic int cov_rx_dir(input int d);
    return (d == 0) ? 1 : 0;
  endfunction

  function automatic bit cov_scoreboard_on();
    return env != null && env.watch_stall;
  endfunction

  function automatic int unsigned cov_loss_total();
    int unsigned total = 0;
    for (int d = 0; d < 2; d++)
    total += env.axi_model[d].lost + env.msg_model[d].lost + env.st_model[d].lost;
    return total;
  endfunction

  // A lane the monitor last found in use is now faulty on the wire
  function automatic bit cov_lane_lost(input int dir);
    for (int i = 0; i < u_channel.mon[dir].width; i++) begin
      if (u_channel.lane_mode[dir][u_channel.mon[dir].phys[i]] != 0) return 1'b1;
    end
    if (u_channel.mon[dir].fec && u_channel.lane_mode[dir][u_channel.mon[dir].parity] != 0) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void cov_state(input int state);
    if (state >= 0 && state <= 8) cover_event[CP_STATE_FIRST+state] = 1'b1;
  endfunction

  // ----------------------------------------------------------------------------
  // Flits on the wire
  // ----------------------------------------------------------------------------
  function automatic void cov_flit(input int dir);
    flit_hdr_t   hdr;
    cred_field_t cred;
    bit          hit;
    bit          resend;
    int          seq;
    hdr  = flit_hdr_t'(u_channel.mon_last_flit[dir][8*240+:32]);
    cred = cred_field_t'(u_channel.mon_last_flit[dir][8*244+:32]);
    hit  = u_channel.mon_last_hit[dir];
    seq  = int'(hdr.seq);

    cov_hold_flit(dir, hdr, cred, hit);

    // IDLE flits of the entry under way
    if (hdr.idle) begin
      if (hit) cov_idle_broken[dir]++;
      else cov_idle_intact[dir]++;
    end else begin
      cov_idle_intact[dir] = 0;
      cov_idle_broken[dir] = 0;
    end

    if (!cov_scoreboard_on()) begin
      cov_prev_resend[dir] = 1'b0;
      return;
    end

    // A resent flit leaves the monitor's next new number where it was
    resend = hdr.is_data && u_channel.mon[dir].next_new != ((seq + 1) & 255);
    if (resend && cov_prev_resend[dir] && cov_prev_seq[dir] == 255 && seq == 0) begin
      cover_event[CP_SEQ_WRAP_IN_REPLAY] = 1'b1;
    end
    cov_prev_resend[dir] = resend;
    cov_prev_seq[dir]    = seq;

    // A NAK for the other direction's flits, delivered while that direction replays
    if (hdr.nak && !hit && cov_prev_resend[1-dir]) cover_event[CP_NAK_DURING_REPLAY] = 1'b1;

    if (hit && (cred.pending.cls != CLS_EMPTY || cred.rotate.cls != CLS_EMPTY)) begin
      cover_event[CP_CORRUPT_CREDIT_FLIT] = 1'b1;
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Lane map, comma offset and eye position at each new flit stream
  // ----------------------------------------------------------------------------
  function automatic void cov_stream(input int dir);
    int width;
    int spares;
    int low;
    int high;
    width  = u_channel.mon[dir].width;
    spares = 0;
    low    = 0;
    high   = 0;
    for (int i = 0; i < width; i++) begin
      int lane;
      int centre;
      lane   = u_channel.mon[dir].phys[i];
      centre = u_channel.eye_centre(dir, lane) % CODES_PER_UI;
      if (centre < 0) centre += CODES_PER_UI;
      if (lane >= NUM_DATA_LANES) spares++;
      if (lane <= 8) low++;
      else high++;
      cov_comma_offset[dir][lane] = u_channel.lane_delay_ui(dir, lane) % WORD_W;
      if (u_channel.lane_delay_ui(dir, lane) % WORD_W == WORD_W - 1) begin
        cover_event[CP_COMMA_OFFSET_31] = 1'b1;
      end
      if (centre <= 4) cover_event[CP_EYE_NEAR_CODE_0] = 1'b1;
      if (centre >= CODES_PER_UI - 5) cover_event[CP_EYE_NEAR_CODE_127] = 1'b1;
    end

    if (width == NUM_DATA_LANES) begin
      case (spares)
        0:       cover_event[CP_MAP_FULL] = 1'b1;
        1:       cover_event[CP_MAP_ONE_REPAIRED] = 1'b1;
        default: cover_event[CP_MAP_TWO_REPAIRED] = 1'b1;
      endcase
    end else if (width == NUM_HALF_LANES) begin
      if (high == 0) cover_event[CP_MAP_LOWER_HALF] = 1'b1;
      if (low == 0) cover_event[CP_MAP_UPPER_HALF] = 1'b1;
    end

    // Map choice with and without FEC, and a change of mode without a reset
    if (u_channel.mon[dir].fec) begin
      if (width == NUM_DATA_LANES) cover_event[CP_FEC_MAP_FULL_FEC] = 1'b1;
      else if (u_channel.mon[dir].parity == 8) cover_event[CP_FEC_MAP_HALF_FEC_8] = 1'b1;
      else cover_event[CP_FEC_MAP_HALF_FEC_17] = 1'b1;
    end else begin
      if (width == NUM_DATA_LANES) cover_event[CP_FEC_MAP_FULL] = 1'b1;
      else cover_event[CP_FEC_MAP_HALF] = 1'b1;
    end
    if (cov_fec_mode[dir] >= 0 && cov_fec_mode[dir] != int'(u_channel.mon[dir].fec) &&
        cov_fec_resets[dir] == env.st[0].resets + env.st[1].resets) begin
      cover_event[CP_FEC_MODE_CHANGE] = 1'b1;
    end
    cov_fec_mode[dir]   = int'(u_channel.mon[dir].fec);
    cov_fec_resets[dir] = env.st[0].resets + env.st[1].resets;

    // Repaired at full width after a lane died under traffic, with nothing lost
    if (cov_death_seen[dir] && width == NUM_DATA_LANES && spares > 0 && !cov_lane_lost(dir)) begin
      if (cov_loss_total() == cov_death_loss[dir] &&
          env.st[0].resets + env.st[1].resets == cov_death_resets[dir]) begin
        cover_event[CP_LANE_REPAIR_NO_LOSS] = 1'b1;
      end
      cov_death_seen[dir] = 1'b0;
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Retrain after a lane loss
  // ----------------------------------------------------------------------------
  // A fall of o_link_up with a lane in use faulty on the wire, unless the
  // partner retrained first, counts once the die's RETRAIN report shows that
  // the fall was a retrain and not a link-down. Which trigger the die saw is
  // left to the RETRAIN_CAUSE points.
  function automatic void cov_retrain_report(input int d);
    if (cov_lane_loss[d]) cover_event[CP_RETRAIN_LANE_LOSS] = 1'b1;
    cov_lane_loss[d]  = 1'b0;
    cov_retraining[d] = 1'b1;
  endfunction

  // ----------------------------------------------------------------------------
  // Low-power idle
  // ----------------------------------------------------------------------------
  // Entries at the die ports. A receiver that enters low power after an
  // intact IDLE flit took the flit, and one whose IDLE flits were all broken
  // on the wire took the invalid lanes.
  function automatic void cov_idle(input int d, input phy_mask_t tx_mask, input phy_mask_t rx_mask);
    int dir;
    bit tx;
    bit rx;
    dir = cov_rx_dir(d);
    tx  = env.st[d].rst_pre && tx_mask === '1;
    rx  = env.st[d].rst_pre && rx_mask === '1;
    if (tx && !cov_tx_idle[d] && env.st[d].link_up) cover_event[CP_IDLE_TX_ENTRY] = 1'b1;
    if (rx && !cov_rx_idle[d] && env.st[d].link_up) begin
      if (cov_idle_intact[dir] > 0) cover_event[CP_IDLE_RX_ENTRY_FLIT] = 1'b1;
      else if (cov_idle_broken[dir] >= PM_IDLE_FLITS) cover_event[CP_IDLE_RX_ENTRY_INVALID] = 1'b1;
      cov_idle_intact[dir] = 0;
      cov_idle_broken[dir] = 0;
    end
    if (!rx && cov_rx_idle[d]) cov_rx_wake[d] = g_cycle;
    cov_tx_idle[d] = tx;
    cov_rx_idle[d] = rx;
  endfunction

  // A fall of o_link_up soon after the receiver woke is a failed exit if the
  // die then reports IDLE_EXIT. A lane of the map whose comma has moved since
  // the stream started fails on its offset, and any other failure is the
  // exit timeout (a dead lane, or lanes that woke without exit blocks).
  function automatic int cov_fail_kind(input int d);
    int dir;
    int lane;
    dir = cov_rx_dir(d);
    if (cov_rx_wake[d] < 0 || g_cycle - cov_rx_wake[d] > CP_EXIT_FAIL_WINDOW) return CP_FAIL_NONE;
    for (int i = 0; i < u_channel.mon[dir].width; i++) begin
      lane = u_channel.mon[dir].phys[i];
      if (u_channel.lane_delay_ui(dir, lane) % WORD_W != cov_comma_offset[dir][lane]) begin
        return CP_FAIL_OFFSET;
      end
    end
    return CP_FAIL_TIMEOUT;
  endfunction

  // Register reads of die d, local or through the partner's window
  function automatic void cov_idle_read(input int d, input logic [15:0] addr,
                                        input logic [31:0] data);
    int cause;
    if ($isunknown(data)) return;
    case (addr)
      REG_LINK_STATUS: begin
        if (data[11:8] == 4'(CAUSE_IDLE_EXIT)) begin
          cover_event[CP_CAUSE_IDLE_EXIT] = 1'b1;
          if (cov_exit_fail[d] == CP_FAIL_OFFSET) cover_event[CP_IDLE_FAIL_OFFSET] = 1'b1;
          if (cov_exit_fail[d] == CP_FAIL_TIMEOUT) cover_event[CP_IDLE_FAIL_TIMEOUT] = 1'b1;
        end
        cov_exit_fail[d] = CP_FAIL_NONE;
      end
      IDLE_REG_STATUS: begin
        cause = int'(data[IDLE_STATUS_CAUSE_LSB+:3]);
        if (cause >= PX_CHUNK && cause <= PX_SOFTWARE) begin
          cover_event[CP_IDLE_EXIT_FIRST+cause-PX_CHUNK] = 1'b1;
        end
        if (cause == PX_HOLD) cover_event[CP_IDLE_EXIT_HOLD_FIRST+d] = 1'b1;
      end
      IDLE_COUNTER_ADDR[IDLE_CNT_REFRESHES]: if (data != 0) cover_event[CP_IDLE_REFRESH] = 1'b1;
      IDLE_COUNTER_ADDR[IDLE_CNT_FALSE_WAKES]: begin
        if (data != 0) cover_event[CP_IDLE_FALSE_WAKE] = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // ----------------------------------------------------------------------------
  // HOLD around idle
  // ----------------------------------------------------------------------------
  // Direction dir carries the own HOLD of die dir, and its clean flits the
  // partner HOLD of die 1 - dir. Data, NAKs, broken flits and credit reports
  // end every quiet run, and an IDLE flit ends its sender's.
  function automatic void cov_hold_flit(input int dir, input flit_hdr_t hdr,
                                        input cred_field_t cred, input bit hit);
    int other;
    bit entering;
    other = 1 - dir;
    cov_hold_own[dir] = hdr.hold;
    if (!hit) cov_hold_partner[dir] = hdr.hold;
    entering = u_channel.mon[other].idle_run > 0 || int'(u_channel.mon[other].state) == CP_MON_IDLE;
    if (!hit && hdr.hold && entering && cov_hold_arrival[other] < 0) begin
      cov_hold_arrival[other] = g_cycle + CP_HOLD_ARRIVAL;
    end
    if (hdr.is_data || hit || hdr.nak) begin
      cov_hold_run[0] = 0;
      cov_hold_run[1] = 0;
    end
    if (hdr.idle || cred.pending.cls != CLS_EMPTY) cov_hold_run[dir] = 0;
  endfunction

  // Transmitter x kept awake past its stay and its entry time by a hold
  function automatic void cov_hold_cycle(input int x);
    bit awake;
    bit hold;
    if (env.st[x].resets != cov_hold_resets[x]) begin
      cov_hold_resets[x] = env.st[x].resets;
      cov_entry_time[x]  = PM_ENTRY_DEFAULT;
      cov_stay[x]        = PM_STAY_DEFAULT;
    end
    if (cov_hold_arrival[x] >= 0 && g_cycle >= cov_hold_arrival[x]) begin
      if (cov_tx_idle[x]) cover_event[CP_IDLE_PARTNER_HOLD] = 1'b1;
      cov_hold_arrival[x] = -1;
    end
    awake = env.st[0].link_up && env.st[1].link_up && !cov_tx_idle[x] &&
        int'(u_channel.mon[x].state) == CP_MON_FLIT;
    hold = cov_hold_own[x] || cov_hold_partner[1-x];
    if (!awake) cov_awake_since[x] = g_cycle;
    if (awake && hold && g_cycle - cov_awake_since[x] >= cov_stay[x]) cov_hold_run[x]++;
    else cov_hold_run[x] = 0;
    if (cov_entry_time[x] > 0 && cov_hold_run[x] == cov_entry_time[x] + CP_HOLD_PIPE) begin
      cover_event[CP_IDLE_HOLD_BLOCKS] = 1'b1;
    end
  endfunction

  // Entry and stay times written to die d, locally or through the window
  function automatic void cov_apb_write(input int d, input logic psel, input logic penable,
                                        input logic pwrite, input logic [15:0] paddr,
                                        input logic [31:0] pwdata, input logic [3:0] pstrb,
                                        input logic pready, input logic pslverr);
    int          target;
    logic [15:0] addr;
    if (!(psel && penable && pwrite && pready === 1'b1 && pslverr === 1'b0)) return;
    target = paddr[15] ? 1 - d : d;
    addr   = paddr & ~REMOTE_WINDOW;
    if (addr == IDLE_REG_ENTRY && pstrb[1:0] == 2'b11) begin
      cov_entry_time[target] = (pwdata[15:0] != 0 && pwdata[15:0] < PM_MIN_QUIET) ? PM_MIN_QUIET :
          int'(pwdata[15:0]);
    end
    if (addr == IDLE_REG_TIMERS && pstrb[3:2] == 2'b11) cov_stay[target] = int'(pwdata[31:16]);
  endfunction

  // ----------------------------------------------------------------------------
  // Sideband frames at the die outputs
  // ----------------------------------------------------------------------------
  // Training request codes and the state each is sent from
  function automatic int cov_code_state(input int code);
    case (code)
      0:       return 1;
      1:       return 2;
      2, 3:    return 3;
      4:       return 4;
      5:       return 5;
      6:       return 6;
      7:       return 8;
      default: return -1;
    endcase
  endfunction

  function automatic void cov_sb_message(input int d, input logic [63:0] msg);
    int kind;
    int opcode;
    bit request;
    int other;
    other  = 1 - d;
    opcode = int'(msg[3:0]);
    if (opcode < 1 || opcode > 4) return;
    kind    = (opcode <= 2) ? 0 : 1;
    request = (opcode == 1 || opcode == 3);

    if (request) begin
      if (cov_sb_req_valid[d][kind] && cov_sb_last_req[d][kind] == msg) begin
        cover_event[CP_SB_RETRY] = 1'b1;
        // A second answer to a request already answered comes from the cache,
        // except for the hello, which is never cached
        if (cov_sb_answered[d][kind] && !(kind == 0 && msg[11:8] == SB_TCODE_HELLO)) begin
          cov_sb_cache_wait[d][kind] = 1'b1;
        end
      end else begin
        cov_sb_last_req[d][kind]   = msg;
        cov_sb_req_valid[d][kind]  = 1'b1;
        cov_sb_answered[d][kind]   = 1'b0;
        cov_sb_cache_wait[d][kind] = 1'b0;
        if (kind == 0 && msg[11:8] == 4'd7) cov_retrain_report(d);
      end
      if (kind == 0) cov_state(cov_code_state(int'(msg[11:8])));
    end else begin
      if (kind == 0) cov_state(int'(msg[15:12]));
      if (cov_sb_req_valid[other][kind] && msg[7:4] == cov_sb_last_req[other][kind][7:4]) begin
        if (cov_sb_cache_wait[other][kind]) cover_event[CP_SB_CACHE_RESPONSE] = 1'b1;
        cov_sb_answered[other][kind]   = 1'b1;
        cov_sb_cache_wait[other][kind] = 1'b0;
      end
    end
  endfunction

  function automatic void cov_sideband(input int d, input logic sb_clk, input logic sb_data);
    if (sb_clk === 1'b1 && cov_sb_clk_prev[d] !== 1'b1) begin
      if (cov_sb_bits[d] < SB_FRAME_W) cov_sb_frame[d][cov_sb_bits[d]] = sb_data;
      cov_sb_bits[d]++;
      cov_sb_quiet[d] = 0;
    end else if (cov_sb_bits[d] > 0) begin
      cov_sb_quiet[d]++;
      if (cov_sb_quiet[d] >= CP_SB_QUIET_CYCLES) begin
        if (cov_sb_bits[d] == SB_FRAME_W) cov_sb_message(d, cov_sb_frame[d][63:0]);
        cov_sb_bits[d] = 0;
      end
    end
    cov_sb_clk_prev[d] = sb_clk;
  endfunction

  // ----------------------------------------------------------------------------
  // Ports of one die: reset, link, APB, AXI, messages and stream
  // ----------------------------------------------------------------------------
  function automatic void cov_axi(input logic [1:0] burst, input logic [2:0] size,
                                  input logic [7:0] len);
    if (burst <= AXI_WRAP) cover_event[CP_AXI_FIRST+7*int'(burst)+int'(size)] = 1'b1;
    if (burst == AXI_INCR && (int'(len) + 1) << size == 4096) cover_event[CP_AXI_INCR_4KB] = 1'b1;
  endfunction

  // A remote read returns the partner's LINK_STATUS, which counts for the
  // cause points but not for the training states of this die.
  function automatic void cov_apb(
      input int d, input logic psel, input logic penable, input logic pwrite,
      input logic [15:0] paddr, input logic [31:0] prdata, input logic pready, input logic pslverr);
    if (!(psel && penable && pready) || pwrite || pslverr) return;
    cov_idle_read(paddr[15] ? 1 - d : d, paddr & ~REMOTE_WINDOW, prdata);
    if ((paddr & ~REMOTE_WINDOW) != REG_LINK_STATUS) return;
    if (paddr == REG_LINK_STATUS) cov_state(int'(prdata[3:0]));
    if (!$isunknown(prdata[11:8]) && prdata[11:8] <= 4'(CAUSE_PARTNER)) begin
      cover_event[CP_CAUSE_FIRST+int'(retrain_cause(prdata))] = 1'b1;
    end
    if (prdata[11:8] == 4'(CAUSE_MOVE_FAIL)) cover_event[CP_CAUSE_MOVE_FAIL] = 1'b1;
  endfunction

  function automatic void cov_die(input int d);
    bit rst;
    bit link;
    int rx;
    rx   = cov_rx_dir(d);
    rst  = env.st[d].rst_pre;
    link = env.st[d].link_up;

    // Reset release enters the reset state, and o_link_up marks the active state
    if (rst && !cov_rst_prev[d]) begin
      cov_state(0);
      cov_retraining[d] = 1'b0;
    end
    if (!link && cov_link_prev[d]) begin
      cov_lane_loss[d] = !cov_retraining[1-d] && cov_lane_lost(rx);
      cov_exit_fail[d] = cov_fail_kind(d);
    end
    if (link && !cov_link_prev[d]) begin
      cov_state(7);
      cov_retraining[d] = 1'b0;
    end
    cov_rst_prev[d]  = rst;
    cov_link_prev[d] = link;

    // A lane of the receive direction dies under traffic
    if (!cov_death_seen[rx] && cov_scoreboard_on() && link && cov_lane_lost(rx)) begin
      cov_death_seen[rx]   = 1'b1;
      cov_death_loss[rx]   = cov_loss_total();
      cov_death_resets[rx] = env.st[0].resets + env.st[1].resets;
    end

    if (env.st_model[rx].aborts != cov_aborts[d]) begin
      cov_aborts[d] = env.st_model[rx].aborts;
      cover_event[CP_STREAM_ABORT] = 1'b1;
    end

    // A class held at zero ingress credits with messages waiting
    for (int c = 0; c < 4; c++) begin
      if (link && env.msg[d].tx_q[c].size() > 0 && env.msg[d].tx_credits[c] == 0) begin
        cov_blocked_run[d][c]++;
        if (cov_blocked_run[d][c] == CP_BLOCKED_CYCLES) cover_event[CP_MSG_BLOCKED_FIRST+c] = 1'b1;
      end else begin
        cov_blocked_run[d][c] = 0;
      end
    end
  endfunction

  always @(negedge clk) begin
    cover_event = '0;
    if (env != null) begin
      cov_die(0);
      cov_die(1);
      cov_sideband(0, a_out_sb_clk, a_out_sb_data);
      cov_sideband(1, b_out_sb_clk, b_out_sb_data);
      cov_idle(0, a_phy_tx_elec_idle, a_phy_rx_low_power);
      cov_idle(1, b_phy_tx_elec_idle, b_phy_rx_low_power);
      cov_hold_cycle(0);
      cov_hold_cycle(1);
      if (cov_fec_corrected) cover_event[CP_FEC_CORRECTED] = 1'b1;
      if (cov_fec_uncorrectable) cover_event[CP_FEC_UNCORRECTABLE] = 1'b1;
      cov_fec_corrected     = 1'b0;
      cov_fec_uncorrectable = 1'b0;
      cov_apb_write(0, apb_a.psel, apb_a.penable, apb_a.pwrite, apb_a.paddr, apb_a.pwdata,
                    apb_a.pstrb, apb_a.pready, apb_a.pslverr);
      cov_apb_write(1, apb_b.psel, apb_b.penable, apb_b.pwrite, apb_b.paddr, apb_b.pwdata,
                    apb_b.pstrb, apb_b.pready, apb_b.pslverr);
      cov_apb(0, apb_a.psel, apb_a.penable, apb_a.pwrite, apb_a.paddr, apb_a.prdata, apb_a.pready,
              apb_a.pslverr);
      cov_apb(1, apb_b.psel, apb_b.penable, apb_b.pwrite, apb_b.paddr, apb_b.prdata, apb_b.pready,
              apb_b.pslverr);
      if (sub_a.awvalid && sub_a.awready) cov_axi(sub_a.awburst, sub_a.awsize, sub_a.awlen);
      if (sub_a.arvalid && sub_a.arready) cov_axi(sub_a.arburst, sub_a.arsize, sub_a.arlen);
      if (sub_b.awvalid && sub_b.awready) cov_axi(sub_b.awburst, sub_b.awsize, sub_b.awlen);
      if (sub_b.arvalid && sub_b.arready) cov_axi(sub_b.arburst, sub_b.arsize, sub_b.arlen);

      for (int dir = 0; dir < 2; dir++) begin
        if (u_channel.mon_flits[dir] != cov_flits[dir]) begin
          cov_flits[dir] = u_channel.mon_flits[dir];
          cov_flit(dir);
        end
        if (u_channel.mon_streams[dir] != cov_streams[dir] && u_channel.mon[dir].state == 1) begin
          cov_streams[dir] = u_channel.mon_streams[dir];
          cov_stream(dir);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  task automatic finish_test();
    int unsigned errors;
    wait_idle(100_000);
    if (loss_on) loss_check();
    if (sel_forced) sel_finish();
    idle_finish();
    env.final_check();
    tb_check(env.st[0].link_up && env.st[1].link_up, "link not up at the end of the test");
    if (env.st[0].link_up && env.st[1].link_up) check_credits_at_rest();
    errors = u_channel.monitor_errors();
    tb_check(errors == 0, $sformatf("flit monitor found %0d errors", errors));
    env.report();
    u_channel.report();
    if (g_errors == 0 && g_checks > 0) begin
      $display("%0d checks", g_checks);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d of %0d checks failed", g_errors, g_checks);
    end
    $finish;
  endtask

  initial begin
    bit known;
    cfg = new();
    cfg.read_plusargs();
    fec_check_examples();
    env =
        new(cfg, die_a, die_b, sub_a, sub_b, mgr_a, mgr_b, msg_a, msg_b, st_a, st_b, apb_a, apb_b);

    // Both dies start in reset, with nothing relying on initial values. The
    // reset reaches the units through two registers, so their assertions
    // wait for it rather than judge the power-up state of those two edges.
    $assertoff(0, u_die_a);
    $assertoff(0, u_die_b);
    fork
      begin
        repeat (3) @(posedge clk);
        $asserton(0, u_die_a);
        $asserton(0, u_die_b);
      end
    join_none
    die_a.rst_n = 1'b0;
    die_b.rst_n = 1'b0;
    env.start_reset(0, 32);
    env.start_reset(1, 32);
    if (cfg.test_name == "first_access") begin
      arm_first_access(0, 0);
      arm_first_access(1, 0);
    end
    fork
      env.run();
    join_none

    sel_setup();
    case (cfg.test_name)
      "basic":              test_basic();
      "axi_bursts":         test_axi_bursts();
      "axi_order":          test_axi_order();
      "axi_latency":        test_axi_latency();
      "msg_block":          test_msg_block();
      "stream_keep":        test_stream_keep();
      "first_access":       test_first_access_ctl();
      "first_access_mid_a": test_first_access_mid(0);
      "first_access_mid_b": test_first_access_mid(1);
      "sb_remote":          test_sb_remote();
      "irq":                test_irq();
      "reset_replay":       test_reset_replay();
      "reset_retrain_a":    test_reset_retrain(0);
      "reset_retrain_b":    test_reset_retrain(1);
      "reset_a":            test_reset(0);
      "reset_b":            test_reset(1);
      "retrain":            test_retrain();
      "throughput":         test_throughput();
      "goodput":            test_goodput("default");
      "round_trip":         test_round_trip();
      "half_width":         test_half_width();
      "lane_death":         test_lane_death();
      "bit_slip":           test_slip(1);
      "word_slip":          test_slip(WORD_W);
      "drift":              test_drift();
      "drift_link_up":      test_drift_link_up();
      "drift_idle":         test_drift_idle();
      "drift_turn":         test_drift_turn();
      "retrain_fail":       test_retrain_fail();
      "replay_errors":      test_replay_errors();
      "drift_retrain":      test_drift_retrain();
      "replay_timeout":     test_replay_timeout();
      "no_framing":         test_no_framing();
      "move_fail":          test_move_fail();
      "eye_edge":           test_eye_edge();
      "sel_goodput":        test_goodput(sel_mode_expected() ? "selective" : "go_back_n");
      "sel_aim_retx":       test_sel_aim(SEL_AIM_RETX);
      "sel_aim_nak":        test_sel_aim(SEL_AIM_SEL_NAK);
      "sel_aim_last":       test_sel_aim_last();
      "sel_first":          test_sel_first();
      "sel_wrap":           test_sel_wrap();
      "sel_retrain":        test_sel_retrain();
      "sel_mismatch":       test_sel_mismatch();
      "retrain_offsets":    test_retrain_offsets();
      "idle_entry_window":  test_idle_entry_window();
      "fec_throughput":     test_fec_throughput();
      "fec_round_trip":     test_fec_round_trip();
      "fec_goodput":        test_fec_goodput();
      "fec_training":       test_fec_training();
      "skew_lane":          test_skew_lane();
      "skew_drift":         test_skew_drift();
      "skew_idle":          test_skew_idle();
      default: begin
        fec_dispatch(cfg.test_name, known);
        if (!known) idle_dispatch(cfg.test_name);
      end
    endcase
    finish_test();
  end

endmodule
