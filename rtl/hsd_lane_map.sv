// ============================================================================
// hsd_lane_map.sv : logical to physical lane maps and muxes
// ============================================================================

module hsd_lane_map
  import hsd_pkg::*;
#(
    parameter int unsigned NUM_MODULES = 1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_load,
    input  phy_mask_t   [               NUM_MODULES-1:0] i_tx_good,
    input  phy_mask_t   [               NUM_MODULES-1:0] i_rx_good,
    input  logic                                         i_tx_fec_request,
    input  logic                                         i_rx_fec_request,
    // One-module builds never read these two
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                         i_tx_modules_in_range,
    input  logic                                         i_rx_modules_in_range,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         o_tx_ok,
    output logic                                         o_tx_half,
    output logic                                         o_rx_ok,
    output logic                                         o_rx_half,
    output lane_map_t   [               NUM_MODULES-1:0] o_tx_map,
    output lane_map_t   [               NUM_MODULES-1:0] o_rx_map,
    output logic                                         o_tx_fec,
    output logic                                         o_rx_fec,
    output lane_idx_t   [               NUM_MODULES-1:0] o_tx_parity_lane,
    output lane_idx_t   [               NUM_MODULES-1:0] o_rx_parity_lane,
    input  tx_pattern_e                                  i_tx_pattern,
    input  data_words_t [               NUM_MODULES-1:0] i_tx_logical,
    input  word_t       [               NUM_MODULES-1:0] i_tx_parity,
    input  phy_words_t  [               NUM_MODULES-1:0] i_tx_pattern_word,
    output phy_words_t  [               NUM_MODULES-1:0] o_phy_tx_word,
    input  phy_words_t  [               NUM_MODULES-1:0] i_rx_word,
    input  phy_mask_t   [               NUM_MODULES-1:0] i_rx_marker,
    input  phy_mask_t   [               NUM_MODULES-1:0] i_rx_valid,
    output data_words_t [               NUM_MODULES-1:0] o_rx_logical,
    output logic        [NUM_MODULES*NUM_DATA_LANES-1:0] o_rx_marker,
    output logic        [NUM_MODULES*NUM_DATA_LANES-1:0] o_rx_valid,
    output word_t       [               NUM_MODULES-1:0] o_rx_parity,
    output logic                                         o_rx_parity_valid
);

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  // Logical lane i sits on physical lane i + SRC_OFFSET[s] for source s.
  localparam int unsigned NUM_SRC = 5;
  localparam int unsigned SRC_SHIFT0 = 0;
  localparam int unsigned SRC_SHIFT1 = 1;
  localparam int unsigned SRC_SHIFT2 = 2;
  localparam int unsigned SRC_UPPER0 = 3;
  localparam int unsigned SRC_UPPER1 = 4;
  localparam int unsigned UPPER_FIRST = NUM_HALF_LANES + 1;
  localparam int unsigned SRC_OFFSET[NUM_SRC] = '{0, 1, 2, UPPER_FIRST, UPPER_FIRST + 1};
  localparam lane_idx_t NO_LANE = '1;
  localparam int unsigned BAD_CNT_W = 2;

  // Physical lanes that can carry the parity lane
  localparam int unsigned LOW_LAST = NUM_HALF_LANES;
  localparam int unsigned UP_LAST = NUM_PHY_LANES - 1;
  localparam int unsigned NUM_PARITY_SRC = 3;
  localparam int unsigned PARITY_LOW = 0;
  localparam int unsigned PARITY_FULL = 1;
  localparam int unsigned PARITY_SPARE = 2;
  localparam int unsigned PARITY_LANE[NUM_PARITY_SRC] = '{LOW_LAST, NUM_DATA_LANES, UP_LAST};

  // Modules
  localparam int unsigned MODULE_W = (NUM_MODULES > 1) ? $clog2(NUM_MODULES) : 1;
  localparam int unsigned NUM_LOGICAL = NUM_MODULES * NUM_DATA_LANES;

  typedef logic [MODULE_W-1:0] module_idx_t;
  typedef logic [NUM_MODULES-1:0] module_mask_t;
  typedef logic [NUM_SRC-1:0] src_sel_t;
  typedef src_sel_t [NUM_DATA_LANES-1:0] logical_sel_t;
  typedef src_sel_t [NUM_PHY_LANES-1:0] physical_sel_t;
  typedef logic [NUM_PARITY_SRC-1:0] parity_sel_t;

  // What one module allows by the single-module rule, with both placements
  typedef struct packed {
    logic         fec_full;
    logic         fec_half;
    logic         full;
    logic         half;
    logical_sel_t full_sel;
    logical_sel_t half_sel;
    parity_sel_t  full_parity;
    parity_sel_t  half_parity;
  } fit_t;

  typedef fit_t [NUM_MODULES-1:0] module_fits_t;

  // Link choices in the order they are tried
  typedef enum logic [2:0] {
    LINK_NONE,
    LINK_BONDED_FEC,
    LINK_FULL_FEC,
    LINK_HALF_FEC,
    LINK_BONDED,
    LINK_FULL,
    LINK_HALF
  } link_e;

  typedef struct packed {
    link_e       kind;
    module_idx_t module_index;
  } link_t;

  typedef struct packed {
    module_mask_t                   in_use;
    logic                           half;
    logic                           fec;
    logic                           fold;
    logical_sel_t [NUM_MODULES-1:0] sel;
    parity_sel_t [NUM_MODULES-1:0]  parity;
  } map_result_t;

  // --------------------------------------------------------------------------
  // Map computation
  // --------------------------------------------------------------------------
  // Logical lane i takes the i-th good lane of its group. A good lane p with
  // b bad lanes below it in the group is that lane for i = p - b.
  function automatic fit_t module_fit(input phy_mask_t good);
    fit_t                        fit;
    logic        [BAD_CNT_W-1:0] bad_below   [NUM_PHY_LANES];
    logic        [BAD_CNT_W-1:0] bad_below_up[NUM_PHY_LANES];
    int unsigned                 good_total;
    int unsigned                 good_low;
    int unsigned                 good_up;
    logic                        low_fits;
    logic                        up_fits;
    logic                        low_free;
    logic                        up_free;

    // Saturating counts of bad lanes below each lane
    bad_below[0] = '0;
    for (int p = 1; p < NUM_PHY_LANES; p++) begin
      bad_below[p] = (bad_below[p-1] == '1 || good[p-1]) ? bad_below[p-1] : bad_below[p-1] + 1'b1;
    end
    for (int p = 0; p < NUM_PHY_LANES; p++) bad_below_up[p] = '0;
    for (int p = UPPER_FIRST + 1; p < NUM_PHY_LANES; p++) begin
      bad_below_up[p] = (bad_below_up[p-1] == '1 || good[p-1]) ? bad_below_up[p-1] :
          bad_below_up[p-1] + 1'b1;
    end

    // Group sizes
    good_total = 0;
    good_low   = 0;
    good_up    = 0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      good_total += int'(good[p]);
      if (p < UPPER_FIRST) good_low += int'(good[p]);
      else good_up += int'(good[p]);
    end
    low_fits     = (good_low >= NUM_HALF_LANES);
    up_fits      = (good_up >= NUM_HALF_LANES);

    // Parity lane at half width: lane 8 or 17, good and free of data
    low_free     = good[LOW_LAST] && (!low_fits || bad_below[LOW_LAST] == '0);
    up_free      = good[UP_LAST] && (low_fits || bad_below_up[UP_LAST] == '0);

    fit.full     = (good_total >= NUM_DATA_LANES);
    fit.half     = low_fits || up_fits;
    fit.fec_full = (good_total > NUM_DATA_LANES);
    fit.fec_half = fit.half && (low_free || up_free);

    // Sources per logical lane at each width
    for (int i = 0; i < NUM_DATA_LANES; i++) begin
      fit.full_sel[i] = '0;
      fit.half_sel[i] = '0;
      for (int s = SRC_SHIFT0; s <= SRC_SHIFT2; s++) begin
        fit.full_sel[i][s] = good[i+s] && (int'(bad_below[i+s]) == s);
      end
      if (i < NUM_HALF_LANES) begin
        if (low_fits) begin
          for (int s = SRC_SHIFT0; s <= SRC_SHIFT1; s++) begin
            fit.half_sel[i][s] = good[i+s] && (int'(bad_below[i+s]) == s);
          end
        end else if (up_fits) begin
          fit.half_sel[i][SRC_UPPER0] = good[UPPER_FIRST+i] && (bad_below_up[UPPER_FIRST+i] == '0);
          fit.half_sel[i][SRC_UPPER1] = good[UPPER_FIRST+i+1] &&
              (bad_below_up[UPPER_FIRST+i+1] == BAD_CNT_W'(1));
        end
      end
    end

    // Parity source: the 17th good lane at full width, lane 8 before lane 17 at half width
    fit.full_parity               = '0;
    fit.full_parity[PARITY_FULL]  = good[NUM_DATA_LANES] && (bad_below[NUM_DATA_LANES] == '0);
    fit.full_parity[PARITY_SPARE] = good[UP_LAST] && (bad_below[UP_LAST] == BAD_CNT_W'(1));
    fit.half_parity               = '0;
    fit.half_parity[PARITY_LOW]   = low_free;
    fit.half_parity[PARITY_SPARE] = !low_free;
    return fit;
  endfunction

  // Lowest module of a mask, module 0 when none
  function automatic module_idx_t first_module(input module_mask_t mask);
    module_idx_t index;
    index = '0;
    for (int m = NUM_MODULES - 1; m >= 0; m--) begin
      if (mask[m]) index = module_idx_t'(m);
    end
    return index;
  endfunction

  // Bonded order on top of the module fits. Both modules only when they are
  // within the cross-module deskew range.
  function automatic link_t choose_link(input module_fits_t fits, input logic fec_request,
                                        input logic in_range);
    link_t        link;
    module_mask_t fec_full;
    module_mask_t fec_half;
    module_mask_t full;
    module_mask_t half;
    logic         bond;

    for (int m = 0; m < NUM_MODULES; m++) begin
      fec_full[m] = fits[m].fec_full;
      fec_half[m] = fits[m].fec_half;
      full[m]     = fits[m].full;
      half[m]     = fits[m].half;
    end
    bond              = (NUM_MODULES > 1) && in_range;

    link.kind         = LINK_NONE;
    link.module_index = '0;
    if (fec_request && bond && &fec_full) begin
      link.kind = LINK_BONDED_FEC;
    end else if (fec_request && |fec_full) begin
      link.kind         = LINK_FULL_FEC;
      link.module_index = first_module(fec_full);
    end else if (fec_request && |fec_half) begin
      link.kind         = LINK_HALF_FEC;
      link.module_index = first_module(fec_half);
    end else if (bond && &full) begin
      link.kind = LINK_BONDED;
    end else if (|full) begin
      link.kind         = LINK_FULL;
      link.module_index = first_module(full);
    end else if (|half) begin
      link.kind         = LINK_HALF;
      link.module_index = first_module(half);
    end
    return link;
  endfunction

  function automatic map_result_t compute_map(input phy_mask_t [NUM_MODULES-1:0] good,
                                              input logic fec_request, input logic in_range);
    map_result_t  result;
    module_fits_t fits;
    link_t        link;
    logic         bonded;
    logic         use_full;

    for (int m = 0; m < NUM_MODULES; m++) fits[m] = module_fit(good[m]);
    link = choose_link(fits, fec_request, in_range);

    bonded = (link.kind == LINK_BONDED_FEC) || (link.kind == LINK_BONDED);
    use_full = bonded || (link.kind == LINK_FULL_FEC) || (link.kind == LINK_FULL);
    result.half = (link.kind == LINK_HALF_FEC) || (link.kind == LINK_HALF);
    result.fec  = (link.kind == LINK_BONDED_FEC) || (link.kind == LINK_FULL_FEC) ||
        (link.kind == LINK_HALF_FEC);
    result.fold = !bonded && (link.module_index != '0);

    for (int m = 0; m < NUM_MODULES; m++) begin
      result.in_use[m] = bonded || (link.kind != LINK_NONE && link.module_index == module_idx_t'(m));
      result.sel[m] = '0;
      result.parity[m] = '0;
      if (result.in_use[m] && use_full) begin
        result.sel[m] = fits[m].full_sel;
        if (result.fec) result.parity[m] = fits[m].full_parity;
      end else if (result.in_use[m] && result.half) begin
        result.sel[m] = fits[m].half_sel;
        if (result.fec) result.parity[m] = fits[m].half_parity;
      end
    end
    return result;
  endfunction

  // Inverse of a logical map: the logical source of every physical lane
  function automatic physical_sel_t invert_map(input logical_sel_t sel);
    physical_sel_t inverse;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      inverse[p] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (p >= SRC_OFFSET[s] && p - SRC_OFFSET[s] < NUM_DATA_LANES) begin
          inverse[p][s] = sel[p-SRC_OFFSET[s]][s];
        end
      end
    end
    return inverse;
  endfunction

  function automatic lane_map_t map_indices(input logical_sel_t sel);
    lane_map_t indices;
    for (int i = 0; i < NUM_DATA_LANES; i++) begin
      indices[i] = NO_LANE;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (sel[i][s]) indices[i] = LANE_IDX_W'(i + SRC_OFFSET[s]);
      end
    end
    return indices;
  endfunction

  function automatic lane_idx_t parity_index(input parity_sel_t sel);
    lane_idx_t index;
    index = NO_LANE;
    for (int k = 0; k < NUM_PARITY_SRC; k++) begin
      if (sel[k]) index = LANE_IDX_W'(PARITY_LANE[k]);
    end
    return index;
  endfunction

  // --------------------------------------------------------------------------
  // Map registers
  // --------------------------------------------------------------------------
  map_result_t                     tx_result;
  map_result_t                     rx_result;
  logic                            tx_ok_r;
  module_mask_t                    tx_in_use_r;
  logic                            tx_half_r;
  logic                            tx_fec_r;
  logic                            tx_fold_r;
  logic                            rx_ok_r;
  module_mask_t                    rx_in_use_r;
  logic                            rx_half_r;
  logic                            rx_fec_r;
  logic                            rx_fold_r;
  physical_sel_t [NUM_MODULES-1:0] tx_sel_r;
  logical_sel_t  [NUM_MODULES-1:0] rx_sel_r;
  parity_sel_t   [NUM_MODULES-1:0] tx_parity_sel_r;
  parity_sel_t   [NUM_MODULES-1:0] rx_parity_sel_r;
  lane_map_t     [NUM_MODULES-1:0] tx_map_r;
  lane_map_t     [NUM_MODULES-1:0] rx_map_r;
  lane_idx_t     [NUM_MODULES-1:0] tx_parity_lane_r;
  lane_idx_t     [NUM_MODULES-1:0] rx_parity_lane_r;

  assign tx_result = compute_map(i_tx_good, i_tx_fec_request, i_tx_modules_in_range);
  assign rx_result = compute_map(i_rx_good, i_rx_fec_request, i_rx_modules_in_range);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_ok_r          <= 1'b0;
      tx_in_use_r      <= '0;
      tx_half_r        <= 1'b0;
      tx_fec_r         <= 1'b0;
      tx_fold_r        <= 1'b0;
      rx_ok_r          <= 1'b0;
      rx_in_use_r      <= '0;
      rx_half_r        <= 1'b0;
      rx_fec_r         <= 1'b0;
      rx_fold_r        <= 1'b0;
      tx_sel_r         <= '0;
      rx_sel_r         <= '0;
      tx_parity_sel_r  <= '0;
      rx_parity_sel_r  <= '0;
      tx_map_r         <= {NUM_LOGICAL{NO_LANE}};
      rx_map_r         <= {NUM_LOGICAL{NO_LANE}};
      tx_parity_lane_r <= {NUM_MODULES{NO_LANE}};
      rx_parity_lane_r <= {NUM_MODULES{NO_LANE}};
    end else if (i_load) begin
      tx_ok_r     <= (tx_result.in_use != '0);
      tx_in_use_r <= tx_result.in_use;
      tx_half_r   <= tx_result.half;
      tx_fec_r    <= tx_result.fec;
      tx_fold_r   <= tx_result.fold;
      rx_ok_r     <= (rx_result.in_use != '0);
      rx_in_use_r <= rx_result.in_use;
      rx_half_r   <= rx_result.half;
      rx_fec_r    <= rx_result.fec;
      rx_fold_r   <= rx_result.fold;
      for (int m = 0; m < NUM_MODULES; m++) begin
        tx_sel_r[m]         <= invert_map(tx_result.sel[m]);
        rx_sel_r[m]         <= rx_result.sel[m];
        tx_parity_sel_r[m]  <= tx_result.parity[m];
        rx_parity_sel_r[m]  <= rx_result.parity[m];
        tx_map_r[m]         <= map_indices(tx_result.sel[m]);
        rx_map_r[m]         <= map_indices(rx_result.sel[m]);
        tx_parity_lane_r[m] <= parity_index(tx_result.parity[m]);
        rx_parity_lane_r[m] <= parity_index(rx_result.parity[m]);
      end
    end
  end

  assign o_tx_ok          = tx_ok_r;
  assign o_tx_half        = tx_half_r;
  assign o_tx_fec         = tx_fec_r;
  assign o_rx_ok          = rx_ok_r;
  assign o_rx_half        = rx_half_r;
  assign o_rx_fec         = rx_fec_r;
  assign o_tx_map         = tx_map_r;
  assign o_rx_map         = rx_map_r;
  assign o_tx_parity_lane = tx_parity_lane_r;
  assign o_rx_parity_lane = rx_parity_lane_r;

  // --------------------------------------------------------------------------
  // Transmit multiplexers
  // --------------------------------------------------------------------------
  // A one-module link on a module above 0 takes logical lanes 0 to 15 and
  // parity word 0, as the lane stage always fills those first.
  phy_words_t [NUM_MODULES-1:0] tx_word_nxt;
  phy_words_t [NUM_MODULES-1:0] tx_word_r;

  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      int unsigned slot;
      slot = tx_fold_r ? 0 : m;
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        word_t flit_word;
        logic  mapped;
        flit_word = '0;
        mapped    = (tx_sel_r[m][p] != '0);
        for (int s = 0; s < NUM_SRC; s++) begin
          if (p >= SRC_OFFSET[s] && p - SRC_OFFSET[s] < NUM_DATA_LANES) begin
            flit_word |= i_tx_logical[slot][p-SRC_OFFSET[s]] & {WORD_W{tx_sel_r[m][p][s]}};
          end
        end
        for (int k = 0; k < NUM_PARITY_SRC; k++) begin
          if (p == PARITY_LANE[k]) begin
            flit_word |= i_tx_parity[slot] & {WORD_W{tx_parity_sel_r[m][k]}};
            mapped |= tx_parity_sel_r[m][k];
          end
        end
        if (i_tx_pattern == PAT_FLIT && mapped) tx_word_nxt[m][p] = flit_word;
        else tx_word_nxt[m][p] = i_tx_pattern_word[m][p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_word_r <= '0;
    end else begin
      tx_word_r <= tx_word_nxt;
    end
  end

  assign o_phy_tx_word = tx_word_r;

  // --------------------------------------------------------------------------
  // Receive multiplexers
  // --------------------------------------------------------------------------
  // A module out of use has no selects and reads zero, so the modules of a
  // folded link can share slot 0.
  data_words_t [               NUM_MODULES-1:0]                     rx_word_nxt;
  logic        [               NUM_MODULES-1:0][NUM_DATA_LANES-1:0] rx_marker_nxt;
  logic        [               NUM_MODULES-1:0][NUM_DATA_LANES-1:0] rx_valid_nxt;
  data_words_t [               NUM_MODULES-1:0]                     rx_word_r;
  logic        [NUM_MODULES*NUM_DATA_LANES-1:0]                     rx_marker_r;
  logic        [NUM_MODULES*NUM_DATA_LANES-1:0]                     rx_valid_r;

  always_comb begin
    rx_word_nxt   = '0;
    rx_marker_nxt = '0;
    rx_valid_nxt  = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      int unsigned slot;
      slot = rx_fold_r ? 0 : m;
      for (int i = 0; i < NUM_DATA_LANES; i++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          if (i + SRC_OFFSET[s] < NUM_PHY_LANES) begin
            rx_word_nxt[slot][i] |= i_rx_word[m][i+SRC_OFFSET[s]] & {WORD_W{rx_sel_r[m][i][s]}};
            rx_marker_nxt[slot][i] |= i_rx_marker[m][i+SRC_OFFSET[s]] & rx_sel_r[m][i][s];
            rx_valid_nxt[slot][i] |= i_rx_valid[m][i+SRC_OFFSET[s]] & rx_sel_r[m][i][s];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_word_r   <= '0;
      rx_marker_r <= '0;
      rx_valid_r  <= '0;
    end else begin
      rx_word_r   <= rx_word_nxt;
      rx_marker_r <= rx_marker_nxt;
      rx_valid_r  <= rx_valid_nxt;
    end
  end

  assign o_rx_logical = rx_word_r;
  assign o_rx_marker  = rx_marker_r;
  assign o_rx_valid   = rx_valid_r;

  // --------------------------------------------------------------------------
  // Receive parity lane
  // --------------------------------------------------------------------------
  // The parity flag is high only when the parity lane of every module in use
  // is valid, because a coded cycle of a bonded link spans both modules.
  word_t [NUM_MODULES-1:0] rx_parity_nxt;
  logic                    rx_parity_valid_nxt;
  word_t [NUM_MODULES-1:0] rx_parity_r;
  logic                    rx_parity_valid_r;

  always_comb begin
    logic [NUM_MODULES-1:0] has_parity;
    logic [NUM_MODULES-1:0] parity_valid;
    rx_parity_nxt = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      int unsigned slot;
      slot            = rx_fold_r ? 0 : m;
      has_parity[m]   = (rx_parity_sel_r[m] != '0);
      parity_valid[m] = 1'b0;
      for (int k = 0; k < NUM_PARITY_SRC; k++) begin
        rx_parity_nxt[slot] |= i_rx_word[m][PARITY_LANE[k]] & {WORD_W{rx_parity_sel_r[m][k]}};
        parity_valid[m] |= i_rx_valid[m][PARITY_LANE[k]] & rx_parity_sel_r[m][k];
      end
    end
    rx_parity_valid_nxt = (has_parity != '0) && ((parity_valid | ~has_parity) == '1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_parity_r       <= '0;
      rx_parity_valid_r <= 1'b0;
    end else begin
      rx_parity_r       <= rx_parity_nxt;
      rx_parity_valid_r <= rx_parity_valid_nxt;
    end
  end

  assign o_rx_parity       = rx_parity_r;
  assign o_rx_parity_valid = rx_parity_valid_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module_check
    for (genvar i = 0; i < NUM_DATA_LANES; i++) begin : g_sel_check
      a_rx_sel_onehot: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        $onehot0(rx_sel_r[m][i]))
        else $error("hsd_lane_map: logical lane %0d of module %0d has several receive sources", i, m);
    end
    for (genvar p = 0; p < NUM_PHY_LANES; p++) begin : g_tx_sel_check
      a_tx_sel_onehot: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        $onehot0(tx_sel_r[m][p]))
        else $error("hsd_lane_map: physical lane %0d of module %0d has several transmit sources", p, m);
    end

    // Parity lane: one source exactly when FEC is in effect, on a lane free of data
    a_tx_parity_sel: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      $onehot0(tx_parity_sel_r[m]) && (tx_parity_sel_r[m] != '0) == (tx_fec_r && tx_in_use_r[m]))
      else $error("hsd_lane_map: transmit parity select of module %0d does not match the FEC state", m);
    a_rx_parity_sel: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      $onehot0(rx_parity_sel_r[m]) && (rx_parity_sel_r[m] != '0) == (rx_fec_r && rx_in_use_r[m]))
      else $error("hsd_lane_map: receive parity select of module %0d does not match the FEC state", m);
    for (genvar k = 0; k < NUM_PARITY_SRC; k++) begin : g_parity_check
      a_tx_parity_free: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        tx_parity_sel_r[m][k] |-> (tx_sel_r[m][PARITY_LANE[k]] == '0))
        else $error("hsd_lane_map: transmit parity lane %0d of module %0d also carries data", PARITY_LANE[k], m);
    end
    for (genvar i = 0; i < NUM_DATA_LANES; i++) begin : g_rx_parity_check
      a_rx_parity_free: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        rx_fec_r && rx_in_use_r[m] |-> (rx_map_r[m][i] != rx_parity_lane_r[m]))
        else $error("hsd_lane_map: logical lane %0d of module %0d reads the receive parity lane", i, m);
    end

    // A module out of use carries nothing
    a_tx_unused: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      !tx_in_use_r[m] |-> (tx_sel_r[m] == '0))
      else $error("hsd_lane_map: module %0d out of the transmit map has selects", m);
    a_rx_unused: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      !rx_in_use_r[m] |-> (rx_sel_r[m] == '0))
      else $error("hsd_lane_map: module %0d out of the receive map has selects", m);
  end

  a_tx_width: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (tx_in_use_r != '0) |-> $countones(tx_sel_r) ==
      $countones(tx_in_use_r) * (tx_half_r ? NUM_HALF_LANES : NUM_DATA_LANES))
    else $error("hsd_lane_map: transmit map does not cover its width");
  a_rx_width: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (rx_in_use_r != '0) |-> $countones(rx_sel_r) ==
      $countones(rx_in_use_r) * (rx_half_r ? NUM_HALF_LANES : NUM_DATA_LANES))
    else $error("hsd_lane_map: receive map does not cover its width");
  a_map_stable: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !$past(i_load) && $past(i_rst_n) |-> $stable(rx_sel_r) && $stable(tx_sel_r)
      && $stable(rx_parity_sel_r) && $stable(tx_parity_sel_r))
    else $error("hsd_lane_map: map changed without a load");

  a_tx_ok: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    tx_ok_r == (tx_in_use_r != '0))
    else $error("hsd_lane_map: transmit map flag does not match the modules in use");
  a_rx_ok: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    rx_ok_r == (rx_in_use_r != '0))
    else $error("hsd_lane_map: receive map flag does not match the modules in use");

  // Half width and a folded link each sit on one module alone
  a_tx_one_module: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (tx_half_r || tx_fold_r || tx_fec_r) |-> (tx_in_use_r != '0) &&
      (!(tx_half_r || tx_fold_r) || $onehot(tx_in_use_r)) && (!tx_fold_r || !tx_in_use_r[0]))
    else $error("hsd_lane_map: transmit width, module or FEC state out of range");
  a_rx_one_module: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (rx_half_r || rx_fold_r || rx_fec_r) |-> (rx_in_use_r != '0) &&
      (!(rx_half_r || rx_fold_r) || $onehot(rx_in_use_r)) && (!rx_fold_r || !rx_in_use_r[0]))
    else $error("hsd_lane_map: receive width, module or FEC state out of range");
  // verilog_format: on
`endif

endmodule
