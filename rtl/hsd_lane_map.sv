// ============================================================================
// hsd_lane_map.sv : logical to physical lane maps and muxes
// ============================================================================

module hsd_lane_map
  import hsd_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_load,
    input  phy_mask_t                        i_tx_good,
    input  phy_mask_t                        i_rx_good,
    input  logic                             i_tx_fec_request,
    input  logic                             i_rx_fec_request,
    output logic                             o_tx_ok,
    output logic                             o_tx_half,
    output logic                             o_rx_ok,
    output logic                             o_rx_half,
    output lane_map_t                        o_tx_map,
    output lane_map_t                        o_rx_map,
    output logic                             o_tx_fec,
    output logic                             o_rx_fec,
    output lane_idx_t                        o_tx_parity_lane,
    output lane_idx_t                        o_rx_parity_lane,
    input  tx_pattern_e                      i_tx_pattern,
    input  data_words_t                      i_tx_logical,
    input  word_t                            i_tx_parity,
    input  phy_words_t                       i_tx_pattern_word,
    output phy_words_t                       o_phy_tx_word,
    input  phy_words_t                       i_rx_word,
    input  phy_mask_t                        i_rx_marker,
    input  phy_mask_t                        i_rx_valid,
    output data_words_t                      o_rx_logical,
    output logic        [NUM_DATA_LANES-1:0] o_rx_marker,
    output logic        [NUM_DATA_LANES-1:0] o_rx_valid,
    output word_t                            o_rx_parity,
    output logic                             o_rx_parity_valid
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

  typedef logic [NUM_SRC-1:0] src_sel_t;
  typedef src_sel_t [NUM_DATA_LANES-1:0] logical_sel_t;
  typedef src_sel_t [NUM_PHY_LANES-1:0] physical_sel_t;
  typedef logic [NUM_PARITY_SRC-1:0] parity_sel_t;

  typedef struct packed {
    logic         ok;
    logic         half;
    logic         fec;
    parity_sel_t  parity;
    logical_sel_t sel;
  } map_result_t;

  // --------------------------------------------------------------------------
  // Map computation
  // --------------------------------------------------------------------------
  // Logical lane i takes the i-th good lane of its group. A good lane p with
  // b bad lanes below it in the group is that lane for i = p - b.
  function automatic map_result_t compute_map(input phy_mask_t good, input logic fec_request);
    map_result_t                 result;
    logic        [BAD_CNT_W-1:0] bad_below   [NUM_PHY_LANES];
    logic        [BAD_CNT_W-1:0] bad_below_up[NUM_PHY_LANES];
    int unsigned                 good_total;
    int unsigned                 good_low;
    int unsigned                 good_up;
    logic                        full;
    logic                        full_parity;
    logic                        low_fits;
    logic                        up_fits;
    logic                        full_fec;
    logic                        half_fec;
    logic                        low_free;
    logic                        up_free;
    logic                        use_full;
    logic                        use_low;
    logic                        use_up;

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
    full        = (good_total >= NUM_DATA_LANES);
    full_parity = (good_total > NUM_DATA_LANES);
    low_fits    = (good_low >= NUM_HALF_LANES);
    up_fits     = (good_up >= NUM_HALF_LANES);

    // Parity lane at half width: lane 8 or 17, good and free of data
    low_free    = good[LOW_LAST] && (!low_fits || bad_below[LOW_LAST] == '0);
    up_free     = good[UP_LAST] && (low_fits || bad_below_up[UP_LAST] == '0);

    // Width decision, FEC placements first when requested
    full_fec    = fec_request && full_parity;
    half_fec    = fec_request && !full_fec && (low_fits || up_fits) && (low_free || up_free);
    use_full    = full_fec || (full && !half_fec);
    use_low     = !use_full && low_fits;
    use_up      = !use_full && !use_low && up_fits;

    result.ok   = use_full || use_low || use_up;
    result.half = use_low || use_up;
    result.fec  = full_fec || half_fec;

    // Sources per logical lane
    for (int i = 0; i < NUM_DATA_LANES; i++) begin
      result.sel[i] = '0;
      for (int s = SRC_SHIFT0; s <= SRC_SHIFT2; s++) begin
        if (i + s < NUM_PHY_LANES && (use_full || (use_low && i < NUM_HALF_LANES && s <= SRC_SHIFT1))) begin
          result.sel[i][s] = good[i+s] && (int'(bad_below[i+s]) == s);
        end
      end
      if (use_up && i < NUM_HALF_LANES) begin
        result.sel[i][SRC_UPPER0] = good[UPPER_FIRST+i] && (bad_below_up[UPPER_FIRST+i] == '0);
        result.sel[i][SRC_UPPER1] = good[UPPER_FIRST+i+1] &&
            (bad_below_up[UPPER_FIRST+i+1] == BAD_CNT_W'(1));
      end
    end

    // Parity source: the 17th good lane at full width, lane 8 before lane 17 at half width
    result.parity = '0;
    if (full_fec) begin
      result.parity[PARITY_FULL]  = good[NUM_DATA_LANES] && (bad_below[NUM_DATA_LANES] == '0);
      result.parity[PARITY_SPARE] = good[UP_LAST] && (bad_below[UP_LAST] == BAD_CNT_W'(1));
    end else if (half_fec) begin
      result.parity[PARITY_LOW]   = low_free;
      result.parity[PARITY_SPARE] = !low_free;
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
  map_result_t   tx_result;
  map_result_t   rx_result;
  logic          tx_ok_r;
  logic          tx_half_r;
  logic          tx_fec_r;
  logic          rx_ok_r;
  logic          rx_half_r;
  logic          rx_fec_r;
  physical_sel_t tx_sel_r;
  logical_sel_t  rx_sel_r;
  parity_sel_t   tx_parity_sel_r;
  parity_sel_t   rx_parity_sel_r;
  lane_map_t     tx_map_r;
  lane_map_t     rx_map_r;
  lane_idx_t     tx_parity_lane_r;
  lane_idx_t     rx_parity_lane_r;

  assign tx_result = compute_map(i_tx_good, i_tx_fec_request);
  assign rx_result = compute_map(i_rx_good, i_rx_fec_request);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_ok_r          <= 1'b0;
      tx_half_r        <= 1'b0;
      tx_fec_r         <= 1'b0;
      rx_ok_r          <= 1'b0;
      rx_half_r        <= 1'b0;
      rx_fec_r         <= 1'b0;
      tx_sel_r         <= '0;
      rx_sel_r         <= '0;
      tx_parity_sel_r  <= '0;
      rx_parity_sel_r  <= '0;
      tx_map_r         <= {NUM_DATA_LANES{NO_LANE}};
      rx_map_r         <= {NUM_DATA_LANES{NO_LANE}};
      tx_parity_lane_r <= NO_LANE;
      rx_parity_lane_r <= NO_LANE;
    end else if (i_load) begin
      tx_ok_r          <= tx_result.ok;
      tx_half_r        <= tx_result.half;
      tx_fec_r         <= tx_result.fec;
      rx_ok_r          <= rx_result.ok;
      rx_half_r        <= rx_result.half;
      rx_fec_r         <= rx_result.fec;
      tx_sel_r         <= invert_map(tx_result.sel);
      rx_sel_r         <= rx_result.sel;
      tx_parity_sel_r  <= tx_result.parity;
      rx_parity_sel_r  <= rx_result.parity;
      tx_map_r         <= map_indices(tx_result.sel);
      rx_map_r         <= map_indices(rx_result.sel);
      tx_parity_lane_r <= parity_index(tx_result.parity);
      rx_parity_lane_r <= parity_index(rx_result.parity);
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
  phy_words_t tx_word_nxt;
  phy_words_t tx_word_r;

  always_comb begin
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      word_t flit_word;
      logic  mapped;
      flit_word = '0;
      mapped    = (tx_sel_r[p] != '0);
      for (int s = 0; s < NUM_SRC; s++) begin
        if (p >= SRC_OFFSET[s] && p - SRC_OFFSET[s] < NUM_DATA_LANES) begin
          flit_word |= i_tx_logical[p-SRC_OFFSET[s]] & {WORD_W{tx_sel_r[p][s]}};
        end
      end
      for (int k = 0; k < NUM_PARITY_SRC; k++) begin
        if (p == PARITY_LANE[k]) begin
          flit_word |= i_tx_parity & {WORD_W{tx_parity_sel_r[k]}};
          mapped |= tx_parity_sel_r[k];
        end
      end
      if (i_tx_pattern == PAT_FLIT && mapped) tx_word_nxt[p] = flit_word;
      else tx_word_nxt[p] = i_tx_pattern_word[p];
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
  data_words_t                      rx_word_nxt;
  logic        [NUM_DATA_LANES-1:0] rx_marker_nxt;
  logic        [NUM_DATA_LANES-1:0] rx_valid_nxt;
  data_words_t                      rx_word_r;
  logic        [NUM_DATA_LANES-1:0] rx_marker_r;
  logic        [NUM_DATA_LANES-1:0] rx_valid_r;

  always_comb begin
    for (int i = 0; i < NUM_DATA_LANES; i++) begin
      rx_word_nxt[i]   = '0;
      rx_marker_nxt[i] = 1'b0;
      rx_valid_nxt[i]  = 1'b0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (i + SRC_OFFSET[s] < NUM_PHY_LANES) begin
          rx_word_nxt[i] |= i_rx_word[i+SRC_OFFSET[s]] & {WORD_W{rx_sel_r[i][s]}};
          rx_marker_nxt[i] |= i_rx_marker[i+SRC_OFFSET[s]] & rx_sel_r[i][s];
          rx_valid_nxt[i] |= i_rx_valid[i+SRC_OFFSET[s]] & rx_sel_r[i][s];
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
  word_t rx_parity_nxt;
  logic  rx_parity_valid_nxt;
  word_t rx_parity_r;
  logic  rx_parity_valid_r;

  always_comb begin
    rx_parity_nxt       = '0;
    rx_parity_valid_nxt = 1'b0;
    for (int k = 0; k < NUM_PARITY_SRC; k++) begin
      rx_parity_nxt |= i_rx_word[PARITY_LANE[k]] & {WORD_W{rx_parity_sel_r[k]}};
      rx_parity_valid_nxt |= i_rx_valid[PARITY_LANE[k]] & rx_parity_sel_r[k];
    end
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
  for (genvar i = 0; i < NUM_DATA_LANES; i++) begin : g_sel_check
    a_rx_sel_onehot: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      $onehot0(rx_sel_r[i]))
      else $error("hsd_lane_map: logical lane %0d has several receive sources", i);
  end
  for (genvar p = 0; p < NUM_PHY_LANES; p++) begin : g_tx_sel_check
    a_tx_sel_onehot: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      $onehot0(tx_sel_r[p]))
      else $error("hsd_lane_map: physical lane %0d has several transmit sources", p);
  end
  a_tx_width: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    tx_ok_r |-> $countones(tx_sel_r) == (tx_half_r ? NUM_HALF_LANES : NUM_DATA_LANES))
    else $error("hsd_lane_map: transmit map does not cover its width");
  a_rx_width: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    rx_ok_r |-> $countones(rx_sel_r) == (rx_half_r ? NUM_HALF_LANES : NUM_DATA_LANES))
    else $error("hsd_lane_map: receive map does not cover its width");
  a_map_stable: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !$past(i_load) && $past(i_rst_n) |-> $stable(rx_sel_r) && $stable(tx_sel_r)
      && $stable(rx_parity_sel_r) && $stable(tx_parity_sel_r))
    else $error("hsd_lane_map: map changed without a load");

  // Parity lane: one source exactly when FEC is in effect, on a lane free of data
  a_tx_parity_sel: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $onehot0(tx_parity_sel_r) && (tx_fec_r == (tx_parity_sel_r != '0)) && (!tx_fec_r || tx_ok_r))
    else $error("hsd_lane_map: transmit parity select does not match the FEC state");
  a_rx_parity_sel: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $onehot0(rx_parity_sel_r) && (rx_fec_r == (rx_parity_sel_r != '0)) && (!rx_fec_r || rx_ok_r))
    else $error("hsd_lane_map: receive parity select does not match the FEC state");
  for (genvar k = 0; k < NUM_PARITY_SRC; k++) begin : g_parity_check
    a_tx_parity_free: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      tx_parity_sel_r[k] |-> (tx_sel_r[PARITY_LANE[k]] == '0))
      else $error("hsd_lane_map: transmit parity lane %0d also carries data", PARITY_LANE[k]);
  end
  for (genvar i = 0; i < NUM_DATA_LANES; i++) begin : g_rx_parity_check
    a_rx_parity_free: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      rx_fec_r |-> (rx_map_r[i] != rx_parity_lane_r))
      else $error("hsd_lane_map: logical lane %0d reads the receive parity lane", i);
  end
  // verilog_format: on
`endif

endmodule
