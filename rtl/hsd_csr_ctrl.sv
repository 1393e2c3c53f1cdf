// ============================================================================
// hsd_csr_ctrl.sv : control registers, configuration and interrupts
// ============================================================================

module hsd_csr_ctrl
  import hsd_pkg::*;
  import hsd_csr_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // Only the execute fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_req_t        i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the interrupt sources are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_evt_t        i_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    output csr_cfg_t        o_cfg,
    output logic            o_irq,
    output logic     [15:0] o_sb_timeout,
    output data_t           o_rdata
);

  localparam int unsigned NUM_IRQ = 8;

  // ==========================================================================
  // Write data
  // ==========================================================================

  data_t wmask;

  always_comb begin
    for (int b = 0; b < 4; b++) wmask[8*b+:8] = {8{i_req.strb[b]}};
  end

  function automatic data_t merge(input data_t old_value, input data_t new_value,
                                  input data_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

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
  data_t    fec_ctrl_r;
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
  localparam data_t FEC_CTRL_MASK = 32'h0000_FF01;

  localparam data_t PM_CTRL_RESET = data_t'({pm_exit_t'(PM_EXIT_DEFAULT), 3'b000, 1'b1});
  localparam data_t PM_ENTRY_RESET = data_t'(PM_ENTRY_DEFAULT);
  localparam data_t PM_TIMERS_RESET = {pm_time_t'(PM_STAY_DEFAULT), pm_time_t'(PM_REFRESH_DEFAULT)};
  localparam data_t FEC_CTRL_RESET = 32'h0000_4000;
  localparam int unsigned PM_EXIT_BIT = 8;

  // A write of 1 to PM_CTRL.EXIT is a request, never stored
  assign pm_sw_exit_nxt = i_req.exec_write && (i_req.kind == R_PM_CTRL)
                       && i_req.strb[PM_EXIT_BIT/8] && i_req.wdata[PM_EXIT_BIT];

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
      fec_ctrl_r   <= FEC_CTRL_RESET;
      pm_sw_exit_r <= 1'b0;
    end else begin
      sw_retrain_r <= 1'b0;
      pm_sw_exit_r <= pm_sw_exit_nxt;
      if (i_req.exec_write) begin
        unique case (i_req.kind)
          R_CTRL: begin
            ctrl_r       <= merge(ctrl_r, i_req.wdata, wmask & CTRL_MASK);
            sw_retrain_r <= i_req.strb[0] && i_req.wdata[1];
          end
          R_CRC_BURST: crc_burst_r <= merge(crc_burst_r, i_req.wdata, wmask & CRC_BURST_MASK);
          R_TIMERS:    timers_r <= merge(timers_r, i_req.wdata, wmask & TIMERS_MASK);
          R_SB_CFG:    sb_cfg_r <= merge(sb_cfg_r, i_req.wdata, wmask & SB_CFG_MASK);
          R_EYE_CFG:   eye_cfg_r <= merge(eye_cfg_r, i_req.wdata, wmask & EYE_CFG_MASK);
          R_WRR:       wrr_r <= merge(wrr_r, i_req.wdata, wmask & WRR_MASK);
          R_PM_CTRL:   pm_ctrl_r <= merge(pm_ctrl_r, i_req.wdata, wmask & PM_CTRL_MASK);
          R_PM_ENTRY:  pm_entry_r <= merge(pm_entry_r, i_req.wdata, wmask & PM_ENTRY_MASK);
          R_PM_TIMERS: pm_timers_r <= merge(pm_timers_r, i_req.wdata, wmask & PM_TIMERS_MASK);
          R_FEC_CTRL:  fec_ctrl_r <= merge(fec_ctrl_r, i_req.wdata, wmask & FEC_CTRL_MASK);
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
    o_cfg.fec_request      = fec_ctrl_r[0];
    o_cfg.mismatch_limit   = fec_ctrl_r[0] ? fec_ctrl_r[15:12] : fec_ctrl_r[11:8];
    for (int p = 0; p < NUM_PROTOCOLS; p++) o_cfg.wrr_weight[p] = wrr_r[4*p+:4];
  end

  assign o_sb_timeout = sb_cfg_r[15:0];

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable_r;

  assign irq_set = {
    i_evt.lane_fail,
    i_evt.replay,
    i_evt.sb_give_up,
    i_evt.crc_err,
    i_evt.train_fail,
    i_evt.retrain,
    i_evt.link_down,
    i_evt.link_up
  };

  // Write one to clear; a new event wins over the clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      logic [NUM_IRQ-1:0] clear_bits;
      clear_bits = '0;
      if (i_req.exec_write && (i_req.kind == R_IRQ_STATUS))
        clear_bits = i_req.wdata[NUM_IRQ-1:0] & wmask[NUM_IRQ-1:0];
      irq_status_r <= (irq_status_r & ~clear_bits) | irq_set;
      if (i_req.exec_write && (i_req.kind == R_IRQ_ENABLE)) begin
        irq_enable_r <= merge(APB_DATA_W'(irq_enable_r), i_req.wdata, wmask) [NUM_IRQ-1:0];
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

  always_comb begin
    o_rdata = '0;
    unique case (i_req.kind)
      R_CTRL:       o_rdata = ctrl_r;
      R_CRC_BURST:  o_rdata = crc_burst_r;
      R_TIMERS:     o_rdata = timers_r;
      R_SB_CFG:     o_rdata = sb_cfg_r;
      R_EYE_CFG:    o_rdata = eye_cfg_r;
      R_WRR:        o_rdata = wrr_r;
      R_IRQ_STATUS: o_rdata = APB_DATA_W'(irq_status_r);
      R_IRQ_ENABLE: o_rdata = APB_DATA_W'(irq_enable_r);
      R_PM_CTRL:    o_rdata = pm_ctrl_r;
      R_PM_ENTRY:   o_rdata = pm_entry_r;
      R_PM_TIMERS:  o_rdata = pm_timers_r;
      R_FEC_CTRL:   o_rdata = fec_ctrl_r;
      default:      o_rdata = '0;
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pm_exit_min :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_cfg.pm_exit_blocks >= pm_exit_t'(PM_EXIT_MIN))
  else $error("hsd_csr: exit length below the minimum");
`endif

endmodule
