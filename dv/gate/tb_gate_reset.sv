// ============================================================================
// tb_gate_reset.sv : netlist leaves reset from unknown state
// ============================================================================

module tb_gate_reset;
  import hsd_pkg::*;

  localparam int unsigned RESET_CYCLES = 32;
  localparam int unsigned CHECK_CYCLES = 2000;
  localparam int unsigned ID_W = 8;
  localparam int unsigned ADDR_W = 64;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  // --------------------------------------------------------------------------
  // Outputs under check
  // --------------------------------------------------------------------------
  phy_codes_t                  phy_data_code;
  phy_codes_t                  phy_mon_code;
  phy_mask_t                   phy_tx_elec_idle;
  phy_mask_t                   phy_rx_low_power;
  logic                        sb_clk;
  logic                        sb_data;
  logic                        s_awready;
  logic                        s_wready;
  logic                        s_bvalid;
  logic                        s_arready;
  logic                        s_rvalid;
  logic                        m_awvalid;
  logic                        m_wvalid;
  logic                        m_bready;
  logic                        m_arvalid;
  logic                        m_rready;
  logic       [           3:0] msg_tx_credit;
  logic                        msg_rx_valid;
  logic                        st_tx_tready;
  logic                        st_rx_tvalid;
  logic                        apb_pready;
  logic                        apb_pslverr;
  logic                        link_up;
  logic                        irq;

  // --------------------------------------------------------------------------
  // Data outputs, valid only beside a valid or ready
  // --------------------------------------------------------------------------
  phy_words_t                  phy_tx_word;
  logic       [      ID_W-1:0] s_bid;
  logic       [           1:0] s_bresp;
  logic       [      ID_W-1:0] s_rid;
  logic       [         511:0] s_rdata;
  logic       [           1:0] s_rresp;
  logic                        s_rlast;
  logic       [      ID_W-1:0] m_awid;
  logic       [    ADDR_W-1:0] m_awaddr;
  logic       [          29:0] m_aw_fields;
  logic       [         511:0] m_wdata;
  logic       [          63:0] m_wstrb;
  logic                        m_wlast;
  logic       [      ID_W-1:0] m_arid;
  logic       [    ADDR_W-1:0] m_araddr;
  logic       [          29:0] m_ar_fields;
  logic       [           1:0] msg_rx_class;
  logic       [         511:0] msg_rx_data;
  logic       [         511:0] st_rx_tdata;
  logic       [          63:0] st_rx_tkeep;
  logic                        st_rx_tlast;
  logic       [APB_DATA_W-1:0] apb_prdata;

  // --------------------------------------------------------------------------
  // Die with quiet, known inputs
  // --------------------------------------------------------------------------
  hsd_top #(
      .AXI_ID_W  (ID_W),
      .AXI_ADDR_W(ADDR_W),
      .AXI_USER_W(0)
  ) u_die (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_test_mode       (1'b0),
      .o_phy_tx_word     (phy_tx_word),
      .i_phy_rx_word     ('0),
      .i_phy_rx_valid    ('0),
      .o_phy_data_code   (phy_data_code),
      .o_phy_mon_code    (phy_mon_code),
      .i_phy_mon_word    ('0),
      .i_phy_clk_good    ('1),
      .o_phy_tx_elec_idle(phy_tx_elec_idle),
      .o_phy_rx_low_power(phy_rx_low_power),
      .i_phy_rx_elec_idle('1),
      .o_sb_clk          (sb_clk),
      .o_sb_data         (sb_data),
      .i_sb_clk          (1'b0),
      .i_sb_data         (1'b0),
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
      .i_s_axi_awuser    (1'b0),
      .i_s_axi_awvalid   (1'b0),
      .o_s_axi_awready   (s_awready),
      .i_s_axi_wdata     ('0),
      .i_s_axi_wstrb     ('0),
      .i_s_axi_wlast     (1'b0),
      .i_s_axi_wvalid    (1'b0),
      .o_s_axi_wready    (s_wready),
      .o_s_axi_bid       (s_bid),
      .o_s_axi_bresp     (s_bresp),
      .o_s_axi_bvalid    (s_bvalid),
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
      .i_s_axi_aruser    (1'b0),
      .i_s_axi_arvalid   (1'b0),
      .o_s_axi_arready   (s_arready),
      .o_s_axi_rid       (s_rid),
      .o_s_axi_rdata     (s_rdata),
      .o_s_axi_rresp     (s_rresp),
      .o_s_axi_rlast     (s_rlast),
      .o_s_axi_rvalid    (s_rvalid),
      .i_s_axi_rready    (1'b1),
      .o_m_axi_awid      (m_awid),
      .o_m_axi_awaddr    (m_awaddr),
      .o_m_axi_awlen     (m_aw_fields[7:0]),
      .o_m_axi_awsize    (m_aw_fields[10:8]),
      .o_m_axi_awburst   (m_aw_fields[12:11]),
      .o_m_axi_awlock    (m_aw_fields[13]),
      .o_m_axi_awcache   (m_aw_fields[17:14]),
      .o_m_axi_awprot    (m_aw_fields[20:18]),
      .o_m_axi_awqos     (m_aw_fields[24:21]),
      .o_m_axi_awregion  (m_aw_fields[28:25]),
      .o_m_axi_awuser    (m_aw_fields[29]),
      .o_m_axi_awvalid   (m_awvalid),
      .i_m_axi_awready   (1'b1),
      .o_m_axi_wdata     (m_wdata),
      .o_m_axi_wstrb     (m_wstrb),
      .o_m_axi_wlast     (m_wlast),
      .o_m_axi_wvalid    (m_wvalid),
      .i_m_axi_wready    (1'b1),
      .i_m_axi_bid       ('0),
      .i_m_axi_bresp     ('0),
      .i_m_axi_bvalid    (1'b0),
      .o_m_axi_bready    (m_bready),
      .o_m_axi_arid      (m_arid),
      .o_m_axi_araddr    (m_araddr),
      .o_m_axi_arlen     (m_ar_fields[7:0]),
      .o_m_axi_arsize    (m_ar_fields[10:8]),
      .o_m_axi_arburst   (m_ar_fields[12:11]),
      .o_m_axi_arlock    (m_ar_fields[13]),
      .o_m_axi_arcache   (m_ar_fields[17:14]),
      .o_m_axi_arprot    (m_ar_fields[20:18]),
      .o_m_axi_arqos     (m_ar_fields[24:21]),
      .o_m_axi_arregion  (m_ar_fields[28:25]),
      .o_m_axi_aruser    (m_ar_fields[29]),
      .o_m_axi_arvalid   (m_arvalid),
      .i_m_axi_arready   (1'b1),
      .i_m_axi_rid       ('0),
      .i_m_axi_rdata     ('0),
      .i_m_axi_rresp     ('0),
      .i_m_axi_rlast     (1'b0),
      .i_m_axi_rvalid    (1'b0),
      .o_m_axi_rready    (m_rready),
      .i_msg_tx_valid    (1'b0),
      .i_msg_tx_class    ('0),
      .i_msg_tx_data     ('0),
      .o_msg_tx_credit   (msg_tx_credit),
      .o_msg_rx_valid    (msg_rx_valid),
      .o_msg_rx_class    (msg_rx_class),
      .o_msg_rx_data     (msg_rx_data),
      .i_msg_rx_credit   ('0),
      .i_st_tx_tvalid    (1'b0),
      .o_st_tx_tready    (st_tx_tready),
      .i_st_tx_tdata     ('0),
      .i_st_tx_tkeep     ('0),
      .i_st_tx_tlast     (1'b0),
      .o_st_rx_tvalid    (st_rx_tvalid),
      .i_st_rx_tready    (1'b1),
      .o_st_rx_tdata     (st_rx_tdata),
      .o_st_rx_tkeep     (st_rx_tkeep),
      .o_st_rx_tlast     (st_rx_tlast),
      .i_apb_psel        (1'b0),
      .i_apb_penable     (1'b0),
      .i_apb_pwrite      (1'b0),
      .i_apb_paddr       ('0),
      .i_apb_pwdata      ('0),
      .i_apb_pstrb       ('0),
      .i_apb_pprot       ('0),
      .o_apb_prdata      (apb_prdata),
      .o_apb_pready      (apb_pready),
      .o_apb_pslverr     (apb_pslverr),
      .o_link_up         (link_up),
      .o_irq             (irq)
  );

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  int unsigned errors;
  int unsigned checks;

  task automatic check_known(input string name, input logic [1023:0] value,
                             input int unsigned width);
    logic [1023:0] mask;
    mask = (width >= 1024) ? '1 : ((1024'(1) << width) - 1);
    checks++;
    if ($isunknown(value & mask)) begin
      errors++;
      if (errors <= 20) $error("tb_gate_reset: %s is unknown at %0t", name, $time);
    end
  endtask

  function automatic int unsigned unknown_bits(input logic [1023:0] value,
                                               input int unsigned width);
    int unsigned count;
    count = 0;
    for (int i = 0; i < width; i++) count += int'($isunknown(value[i]));
    return count;
  endfunction

  // Data outputs with unknown bits are counted for the log only
  task automatic count_data();
    int unsigned total;
    total = unknown_bits(phy_tx_word, $bits(phy_tx_word));
    total += unknown_bits(s_rdata, 512) + unknown_bits(m_wdata, 512);
    total += unknown_bits(msg_rx_data, 512) + unknown_bits(st_rx_tdata, 512);
    total += unknown_bits(apb_prdata, APB_DATA_W);
    total += unknown_bits({s_bid, s_bresp, s_rid, s_rresp, s_rlast}, 2 * ID_W + 5);
    total += unknown_bits(
        {m_awid, m_awaddr, m_aw_fields, m_arid, m_araddr, m_ar_fields}, 2 * (ID_W + ADDR_W + 30)
    );
    total += unknown_bits({m_wstrb, m_wlast, msg_rx_class, st_rx_tkeep, st_rx_tlast}, 132);
    $display("RESULT data output bits unknown after %0d cycles: %0d", CHECK_CYCLES, total);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #100ps rst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(posedge clk);
      #1ns;
      check_known("o_phy_data_code", phy_data_code, $bits(phy_data_code));
      check_known("o_phy_mon_code", phy_mon_code, $bits(phy_mon_code));
      check_known("o_phy_tx_elec_idle", phy_tx_elec_idle, $bits(phy_tx_elec_idle));
      check_known("o_phy_rx_low_power", phy_rx_low_power, $bits(phy_rx_low_power));
      check_known("o_sb_clk", sb_clk, 1);
      check_known("o_sb_data", sb_data, 1);
      check_known("o_s_axi_awready", s_awready, 1);
      check_known("o_s_axi_wready", s_wready, 1);
      check_known("o_s_axi_bvalid", s_bvalid, 1);
      check_known("o_s_axi_arready", s_arready, 1);
      check_known("o_s_axi_rvalid", s_rvalid, 1);
      check_known("o_m_axi_awvalid", m_awvalid, 1);
      check_known("o_m_axi_wvalid", m_wvalid, 1);
      check_known("o_m_axi_bready", m_bready, 1);
      check_known("o_m_axi_arvalid", m_arvalid, 1);
      check_known("o_m_axi_rready", m_rready, 1);
      check_known("o_msg_tx_credit", msg_tx_credit, 4);
      check_known("o_msg_rx_valid", msg_rx_valid, 1);
      check_known("o_st_tx_tready", st_tx_tready, 1);
      check_known("o_st_rx_tvalid", st_rx_tvalid, 1);
      check_known("o_apb_pready", apb_pready, 1);
      check_known("o_apb_pslverr", apb_pslverr, 1);
      check_known("o_link_up", link_up, 1);
      check_known("o_irq", irq, 1);
    end

    count_data();
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
