// ============================================================================
// hsd_ltsm_lanes.sv : lane sets and widths of training
// ============================================================================

module hsd_ltsm_lanes
  import hsd_pkg::*;
#(
    parameter int unsigned STABLE_CYCLES = 256,
    parameter int unsigned NUM_MODULES   = 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  phy_mask_t [NUM_MODULES-1:0] i_phy_clk_good,
    input  phy_mask_t [NUM_MODULES-1:0] i_phy_rx_valid,
    input  logic                        i_clock_check,
    input  logic                        i_clock_load,
    input  logic                        i_pass_load,
    input  phy_mask_t [NUM_MODULES-1:0] i_dll_lane_pass,
    input  logic                        i_good_load,
    input  phy_mask_t [NUM_MODULES-1:0] i_align_lane_ok,
    input  logic                        i_request_load,
    input  logic                        i_fec_request,
    input  logic                        i_width_load,
    input  logic                        i_map_tx_half,
    input  logic                        i_map_rx_half,
    // One-module builds never read these two
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [NUM_MODULES-1:0] i_map_tx_modules,
    input  logic      [NUM_MODULES-1:0] i_map_rx_modules,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_stable,
    output phy_mask_t [NUM_MODULES-1:0] o_found,
    output phy_mask_t [NUM_MODULES-1:0] o_clk_set,
    output phy_mask_t [NUM_MODULES-1:0] o_passed,
    output phy_mask_t [NUM_MODULES-1:0] o_rx_good,
    output logic                        o_fec_request,
    output logic                        o_tx_half,
    output logic                        o_rx_half,
    output logic      [NUM_MODULES-1:0] o_tx_modules,
    output logic      [NUM_MODULES-1:0] o_rx_modules
);

  localparam int unsigned STABLE_W = $clog2(STABLE_CYCLES + 1);

  typedef phy_mask_t [NUM_MODULES-1:0] lane_set_t;

  lane_set_t                found_r;
  lane_set_t                found_prev_r;
  logic      [STABLE_W-1:0] stable_r;
  lane_set_t                clk_set_r;
  lane_set_t                pass_r;
  lane_set_t                rx_good_r;
  logic                     fec_request_r;
  logic                     tx_half_r;
  logic                     rx_half_r;

  // ==========================================================================
  // Clock check: lanes found must hold still
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r      <= '0;
      found_prev_r <= '0;
      stable_r     <= '0;
    end else begin
      found_r      <= i_phy_clk_good & i_phy_rx_valid;
      found_prev_r <= found_r;
      if (!i_clock_check || (found_r != found_prev_r)) stable_r <= '0;
      else if (int'(stable_r) != STABLE_CYCLES) stable_r <= stable_r + 1'b1;
    end
  end

  assign o_stable = (int'(stable_r) == STABLE_CYCLES) && (found_r != '0);
  assign o_found  = found_r;

  // ==========================================================================
  // Training results
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clk_set_r     <= '0;
      pass_r        <= '0;
      rx_good_r     <= '0;
      fec_request_r <= 1'b0;
      tx_half_r     <= 1'b0;
      rx_half_r     <= 1'b0;
    end else begin
      if (i_clock_load) clk_set_r <= found_r;
      if (i_pass_load) pass_r <= i_dll_lane_pass & clk_set_r;
      if (i_good_load) rx_good_r <= clk_set_r & pass_r & i_align_lane_ok;
      // Sampled with the REPAIR report, which carries the same value
      if (i_request_load) fec_request_r <= i_fec_request;
      if (i_width_load) begin
        tx_half_r <= i_map_tx_half;
        rx_half_r <= i_map_rx_half;
      end
    end
  end

  assign o_clk_set     = clk_set_r;
  assign o_passed      = pass_r;
  assign o_rx_good     = rx_good_r;
  assign o_fec_request = fec_request_r;
  assign o_tx_half     = tx_half_r;
  assign o_rx_half     = rx_half_r;

  // ==========================================================================
  // Modules in use
  // ==========================================================================

  if (NUM_MODULES > 1) begin : g_modules
    logic [NUM_MODULES-1:0] tx_modules_r;
    logic [NUM_MODULES-1:0] rx_modules_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tx_modules_r <= '0;
        rx_modules_r <= '0;
      end else if (i_width_load) begin
        tx_modules_r <= i_map_tx_modules;
        rx_modules_r <= i_map_rx_modules;
      end
    end

    assign o_tx_modules = tx_modules_r;
    assign o_rx_modules = rx_modules_r;
  end else begin : g_single
    assign o_tx_modules = '1;
    assign o_rx_modules = '1;
  end

endmodule
