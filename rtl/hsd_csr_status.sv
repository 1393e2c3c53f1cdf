// ============================================================================
// hsd_csr_status.sv : read data of the status registers
// ============================================================================

module hsd_csr_status
  import hsd_pkg::*;
  import hsd_csr_pkg::*;
#(
    parameter int unsigned NUM_MODULES = 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Only the kind and the index are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_req_t                         i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ltsm_state_e                      i_state,
    input  retrain_cause_e                   i_retrain_cause,
    input  logic                             i_link_up,
    input  logic                             i_tx_half,
    input  logic                             i_rx_half,
    input  lane_map_t      [NUM_MODULES-1:0] i_tx_map,
    input  lane_map_t      [NUM_MODULES-1:0] i_rx_map,
    input  logic           [NUM_MODULES-1:0] i_tx_modules,
    input  logic           [NUM_MODULES-1:0] i_rx_modules,
    input  phy_mask_t      [NUM_MODULES-1:0] i_clk_good,
    input  phy_mask_t      [NUM_MODULES-1:0] i_lane_pass,
    input  phy_mask_t      [NUM_MODULES-1:0] i_lane_locked,
    input  phy_mask_t      [NUM_MODULES-1:0] i_lane_deskewed,
    input  phy_codes_t     [NUM_MODULES-1:0] i_data_code,
    input  phy_codes_t     [NUM_MODULES-1:0] i_mon_code,
    input  phy_codes_t     [NUM_MODULES-1:0] i_eye_lo,
    input  phy_codes_t     [NUM_MODULES-1:0] i_eye_hi,
    input  pool_vec_t                        i_cred_avail,
    input  logic                             i_sel_mode,
    input  pm_tx_state_e                     i_pm_tx_state,
    input  pm_rx_state_e                     i_pm_rx_state,
    input  pm_exit_cause_e                   i_pm_exit_cause,
    input  logic                             i_pm_partner_support,
    input  pm_exit_t                         i_pm_partner_blocks,
    input  logic                             i_pm_hold,
    input  logic                             i_pm_partner_hold,
    input  logic                             i_pm_hold_urgent,
    input  logic                             i_link_down,
    input  logic                             i_tx_fec,
    input  logic                             i_rx_fec,
    input  logic                             i_partner_fec_request,
    input  lane_idx_t      [NUM_MODULES-1:0] i_tx_parity_lane,
    input  lane_idx_t      [NUM_MODULES-1:0] i_rx_parity_lane,
    // The single-module build shows no module skew
    /* verilator lint_off UNUSEDSIGNAL */
    input  module_skew_t                     i_module_skew,
    input  logic                             i_module_skew_valid,
    input  logic                             i_module_skew_apart,
    /* verilator lint_on UNUSEDSIGNAL */
    output data_t                            o_rdata
);

  localparam int unsigned LINK_SEL_MODE_BIT = 12;
  localparam int unsigned MAP_FIELD_W = 8;
  localparam int unsigned MAP_MODULE_BIT = 5;
  localparam lane_idx_t UNMAPPED_LANE = '1;
  localparam int unsigned HIGH_MODULE = NUM_MODULES - 1;

  // ==========================================================================
  // Status words
  // ==========================================================================

  logic  [INDEX_W-1:0] lane;
  data_t               pm_status;
  data_t               lane_status;
  data_t               lane_eye;
  data_t               cred_word;

  assign lane = i_req.index;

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
  // lane or class reads zero instead of an undefined element. Lanes 18 to 35
  // of the single-module build are such indices.
  always_comb begin
    lane_status = '0;
    lane_eye    = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        if (lane == INDEX_W'(m * NUM_PHY_LANES + l)) begin
          lane_status[0] = i_clk_good[m][l];
          lane_status[1] = i_lane_pass[m][l];
          lane_status[2] = i_lane_locked[m][l];
          lane_status[3] = i_lane_deskewed[m][l];
          lane_status[14:8] = i_data_code[m][l];
          lane_status[22:16] = i_mon_code[m][l];
          lane_eye[6:0] = i_eye_lo[m][l];
          lane_eye[14:8] = i_eye_hi[m][l];
          lane_eye[22:16]    = (i_eye_hi[m][l] >= i_eye_lo[m][l])
                             ? i_eye_hi[m][l] - i_eye_lo[m][l] + 1'b1 : '0;
        end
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
    fec_status[12:8]  = i_tx_parity_lane[0];
    fec_status[20:16] = i_rx_parity_lane[0];
    if (fec_hidden_r || i_link_down) fec_status = FEC_STATUS_RESET;
  end

  // ==========================================================================
  // Widths and modules
  // ==========================================================================

  // LINK_WIDTH and FEC_PARITY1 are hidden with FEC_STATUS, whose reset value
  // leaves both at zero apart from BUILD_MODULES
  function automatic logic [5:0] map_lanes(input logic [NUM_MODULES-1:0] modules, input logic half);
    if (&modules && (NUM_MODULES > 1)) return 6'(2 * NUM_DATA_LANES);
    if (|modules) return half ? 6'(NUM_HALF_LANES) : 6'(NUM_DATA_LANES);
    return '0;
  endfunction

  logic  shown;
  data_t link_width;
  data_t fec_parity1;
  data_t module_skew;

  assign shown = !(fec_hidden_r || i_link_down);

  always_comb begin
    link_width        = '0;
    link_width[25:24] = 2'(NUM_MODULES);
    if (shown) begin
      link_width[5:0]   = map_lanes(i_tx_modules, i_tx_half);
      link_width[13:8]  = map_lanes(i_rx_modules, i_rx_half);
      link_width[17:16] = 2'(i_tx_modules);
      link_width[21:20] = 2'(i_rx_modules);
    end
  end

  always_comb begin
    fec_parity1 = '0;
    module_skew = '0;
    if (NUM_MODULES > 1) begin
      module_skew[MODULE_SKEW_W-1:0] = i_module_skew;
      module_skew[16]                = i_module_skew_valid;
      module_skew[17]                = i_module_skew_apart;
      if (shown) begin
        fec_parity1[0] = i_tx_fec && i_tx_modules[HIGH_MODULE];
        fec_parity1[1] = i_rx_fec && i_rx_modules[HIGH_MODULE];
        if (fec_parity1[0]) fec_parity1[12:8] = i_tx_parity_lane[HIGH_MODULE];
        if (fec_parity1[1]) fec_parity1[20:16] = i_rx_parity_lane[HIGH_MODULE];
      end
    end
  end

  // ==========================================================================
  // Maps
  // ==========================================================================

  // Logical lanes 0 to 15 are on module 1 when it carries the map alone, and
  // lanes 16 to 31 only at 32 lanes. At half width with FEC the parity lane
  // is logical lane 8.
  typedef logic [MAP_FIELD_W-1:0] map_field_t;
  typedef map_field_t [2*NUM_DATA_LANES-1:0] map_view_t;

  function automatic map_view_t map_view(
      input lane_map_t [NUM_MODULES-1:0] map, input logic [NUM_MODULES-1:0] modules,
      input logic half, input logic fec, input lane_idx_t [NUM_MODULES-1:0] parity_lane);
    map_view_t view;
    logic      alone;
    logic      both;
    lane_map_t low_map;
    lane_idx_t low_parity;
    view       = '0;
    alone      = (NUM_MODULES > 1) && !modules[0] && modules[HIGH_MODULE];
    both       = (NUM_MODULES > 1) && (&modules);
    low_map    = alone ? map[HIGH_MODULE] : map[0];
    low_parity = alone ? parity_lane[HIGH_MODULE] : parity_lane[0];
    if (half && fec) low_map[NUM_HALF_LANES] = low_parity;
    for (int l = 0; l < NUM_DATA_LANES; l++) begin
      view[l] = map_field_t'(low_map[l]);
      view[l][MAP_MODULE_BIT] = alone;
    end
    if (NUM_MODULES > 1) begin
      for (int l = 0; l < NUM_DATA_LANES; l++) begin
        view[NUM_DATA_LANES+l] = map_field_t'(UNMAPPED_LANE);
        if (both) begin
          view[NUM_DATA_LANES+l] = map_field_t'(map[HIGH_MODULE][l]);
          view[NUM_DATA_LANES+l][MAP_MODULE_BIT] = 1'b1;
        end
      end
    end
    return view;
  endfunction

  map_view_t tx_view;
  map_view_t rx_view;

  assign tx_view = map_view(i_tx_map, i_tx_modules, i_tx_half, i_tx_fec, i_tx_parity_lane);
  assign rx_view = map_view(i_rx_map, i_rx_modules, i_rx_half, i_rx_fec, i_rx_parity_lane);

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
        for (int k = 0; k < 4; k++) o_rdata[8*k+:8] = tx_view[4*i_req.index[2:0]+k];
      end
      R_RX_MAP: begin
        for (int k = 0; k < 4; k++) o_rdata[8*k+:8] = rx_view[4*i_req.index[2:0]+k];
      end
      R_CRED: o_rdata = cred_word;
      R_LANE_STATUS: o_rdata = lane_status;
      R_LANE_EYE: o_rdata = lane_eye;
      R_PM_STATUS: o_rdata = pm_status;
      R_FEC_STATUS: o_rdata = fec_status;
      R_LINK_WIDTH: o_rdata = link_width;
      R_MODULE_SKEW: o_rdata = module_skew;
      R_FEC_PARITY1: o_rdata = fec_parity1;
      default: o_rdata = '0;
    endcase
  end

endmodule
