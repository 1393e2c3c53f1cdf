// ============================================================================
// hsd_csr_status.sv : read data of the status registers
// ============================================================================

module hsd_csr_status
  import hsd_pkg::*;
  import hsd_csr_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    // Only the kind and the index are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_req_t       i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ltsm_state_e    i_state,
    input  retrain_cause_e i_retrain_cause,
    input  logic           i_link_up,
    input  logic           i_tx_half,
    input  logic           i_rx_half,
    input  lane_map_t      i_tx_map,
    input  lane_map_t      i_rx_map,
    input  phy_mask_t      i_clk_good,
    input  phy_mask_t      i_lane_pass,
    input  phy_mask_t      i_lane_locked,
    input  phy_mask_t      i_lane_deskewed,
    input  phy_codes_t     i_data_code,
    input  phy_codes_t     i_mon_code,
    input  phy_codes_t     i_eye_lo,
    input  phy_codes_t     i_eye_hi,
    input  pool_vec_t      i_cred_avail,
    input  logic           i_sel_mode,
    input  pm_tx_state_e   i_pm_tx_state,
    input  pm_rx_state_e   i_pm_rx_state,
    input  pm_exit_cause_e i_pm_exit_cause,
    input  logic           i_pm_partner_support,
    input  pm_exit_t       i_pm_partner_blocks,
    input  logic           i_pm_hold,
    input  logic           i_pm_partner_hold,
    input  logic           i_pm_hold_urgent,
    input  logic           i_link_down,
    input  logic           i_tx_fec,
    input  logic           i_rx_fec,
    input  logic           i_partner_fec_request,
    input  lane_idx_t      i_tx_parity_lane,
    input  lane_idx_t      i_rx_parity_lane,
    output data_t          o_rdata
);

  localparam int unsigned LINK_SEL_MODE_BIT = 12;

  // ==========================================================================
  // Status words
  // ==========================================================================

  logic  [4:0] lane;
  data_t       pm_status;
  data_t       lane_status;
  data_t       lane_eye;
  data_t       cred_word;

  assign lane = i_req.index[4:0];

  always_comb begin
    pm_status        = '0;
    pm_status[2:0]   = i_pm_tx_state;
    pm_status[6:4]   = i_pm_rx_state;
    pm_status[10:8]  = i_pm_exit_cause;
    pm_status[12]    = i_pm_partner_support;
    pm_status[19:16] = i_pm_partner_blocks;
    pm_status[20]    = i_pm_hold;
    pm_status[21]    = i_pm_partner_hold;
    pm_status[22]    = i_pm_hold_urgent;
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
    cred_word = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (i_req.index[2:0] == 3'(c)) cred_word = APB_DATA_W'(i_cred_avail[c]);
    end
  end

  // ==========================================================================
  // FEC status
  // ==========================================================================

  // Reset values are shown from a link-down until lane repair passes on to
  // parameter exchange, because the lane map keeps its FEC outputs through a
  // link-down and loads new ones only in lane repair.
  localparam data_t FEC_STATUS_RESET = 32'h001F_1F00;

  logic  fec_hidden_r;
  logic  repair_r;
  logic  repair_done;
  data_t fec_status;

  assign repair_done = repair_r && (i_state == LT_PARAM);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fec_hidden_r <= 1'b1;
      repair_r     <= 1'b0;
    end else begin
      repair_r <= (i_state == LT_REPAIR);
      if (i_link_down) fec_hidden_r <= 1'b1;
      else if (repair_done) fec_hidden_r <= 1'b0;
    end
  end

  always_comb begin
    fec_status        = '0;
    fec_status[0]     = i_tx_fec;
    fec_status[1]     = i_rx_fec;
    fec_status[2]     = i_partner_fec_request;
    fec_status[12:8]  = i_tx_parity_lane;
    fec_status[20:16] = i_rx_parity_lane;
    if (fec_hidden_r || i_link_down) fec_status = FEC_STATUS_RESET;
  end

  // ==========================================================================
  // Maps
  // ==========================================================================

  // At half width with FEC the parity lane is logical lane 8
  lane_map_t tx_map_shown;
  lane_map_t rx_map_shown;

  always_comb begin
    tx_map_shown = i_tx_map;
    rx_map_shown = i_rx_map;
    if (i_tx_half && i_tx_fec) tx_map_shown[NUM_HALF_LANES] = i_tx_parity_lane;
    if (i_rx_half && i_rx_fec) rx_map_shown[NUM_HALF_LANES] = i_rx_parity_lane;
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    o_rdata = '0;
    unique case (i_req.kind)
      R_ID: o_rdata = ID_VALUE;
      R_VERSION: o_rdata = VERSION_VALUE;
      R_LINK: begin
        o_rdata = {20'd0, i_retrain_cause, 1'b0, i_rx_half, i_tx_half, i_link_up, i_state};
        o_rdata[LINK_SEL_MODE_BIT] = i_sel_mode;
      end
      R_TX_MAP: begin
        for (int k = 0; k < 4; k++) o_rdata[8*k+:8] = 8'(tx_map_shown[4*i_req.index[1:0]+k]);
      end
      R_RX_MAP: begin
        for (int k = 0; k < 4; k++) o_rdata[8*k+:8] = 8'(rx_map_shown[4*i_req.index[1:0]+k]);
      end
      R_CRED: o_rdata = cred_word;
      R_LANE_STATUS: o_rdata = lane_status;
      R_LANE_EYE: o_rdata = lane_eye;
      R_PM_STATUS: o_rdata = pm_status;
      R_FEC_STATUS: o_rdata = fec_status;
      default: o_rdata = '0;
    endcase
  end

endmodule
