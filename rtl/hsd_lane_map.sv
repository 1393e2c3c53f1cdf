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
    output logic                             o_tx_ok,
    output logic                             o_tx_half,
    output logic                             o_rx_ok,
    output logic                             o_rx_half,
    output lane_map_t                        o_tx_map,
    output lane_map_t                        o_rx_map,
    input  tx_pattern_e                      i_tx_pattern,
    input  data_words_t                      i_tx_logical,
    input  phy_words_t                       i_tx_pattern_word,
    output phy_words_t                       o_phy_tx_word,
    input  phy_words_t                       i_rx_word,
    input  phy_mask_t                        i_rx_marker,
    input  phy_mask_t                        i_rx_valid,
    output data_words_t                      o_rx_logical,
    output logic        [NUM_DATA_LANES-1:0] o_rx_marker,
    output logic        [NUM_DATA_LANES-1:0] o_rx_valid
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

  typedef logic [NUM_SRC-1:0] src_sel_t;
  typedef src_sel_t [NUM_DATA_LANES-1:0] logical_sel_t;
  typedef src_sel_t [NUM_PHY_LANES-1:0] physical_sel_t;

  typedef struct packed {
    logic         ok;
    logic         half;
    logical_sel_t sel;
  } map_result_t;

  // --------------------------------------------------------------------------
  // Map computation
  // --------------------------------------------------------------------------
  // Logical lane i takes the i-th good lane of its group. A good lane p with
  // b bad lanes below it in the group is that lane for i = p - b.
  function automatic map_result_t compute_map(input phy_mask_t good);
    map_result_t                 result;
    logic        [BAD_CNT_W-1:0] bad_below   [NUM_PHY_LANES];
    logic        [BAD_CNT_W-1:0] bad_below_up[NUM_PHY_LANES];
    int unsigned                 good_total;
    int unsigned                 good_low;
    int unsigned                 good_up;
    logic                        full;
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

    // Width decision
    good_total = 0;
    good_low   = 0;
    good_up    = 0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      good_total += int'(good[p]);
      if (p < UPPER_FIRST) good_low += int'(good[p]);
      else good_up += int'(good[p]);
    end
    full        = (good_total >= NUM_DATA_LANES);
    use_low     = !full && (good_low >= NUM_HALF_LANES);
    use_up      = !full && !use_low && (good_up >= NUM_HALF_LANES);

    result.ok   = full || use_low || use_up;
    result.half = use_low || use_up;

    // Sources per logical lane
    for (int i = 0; i < NUM_DATA_LANES; i++) begin
      result.sel[i] = '0;
      for (int s = SRC_SHIFT0; s <= SRC_SHIFT2; s++) begin
        if (i + s < NUM_PHY_LANES && (full || (use_low && i < NUM_HALF_LANES && s <= SRC_SHIFT1))) begin
          result.sel[i][s] = good[i+s] && (int'(bad_below[i+s]) == s);
        end
      end
      if (use_up && i < NUM_HALF_LANES) begin
        result.sel[i][SRC_UPPER0] = good[UPPER_FIRST+i] && (bad_below_up[UPPER_FIRST+i] == '0);
        result.sel[i][SRC_UPPER1] = good[UPPER_FIRST+i+1] &&
            (bad_below_up[UPPER_FIRST+i+1] == BAD_CNT_W'(1));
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

  // --------------------------------------------------------------------------
  // Map registers
  // --------------------------------------------------------------------------
  map_result_t   tx_result;
  map_result_t   rx_result;
  logic          tx_ok_r;
  logic          tx_half_r;
  logic          rx_ok_r;
  logic          rx_half_r;
  physical_sel_t tx_sel_r;
  logical_sel_t  rx_sel_r;
  lane_map_t     tx_map_r;
  lane_map_t     rx_map_r;

  assign tx_result = compute_map(i_tx_good);
  assign rx_result = compute_map(i_rx_good);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_ok_r   <= 1'b0;
      tx_half_r <= 1'b0;
      rx_ok_r   <= 1'b0;
      rx_half_r <= 1'b0;
      tx_sel_r  <= '0;
      rx_sel_r  <= '0;
      tx_map_r  <= {NUM_DATA_LANES{NO_LANE}};
      rx_map_r  <= {NUM_DATA_LANES{NO_LANE}};
    end else if (i_load) begin
      tx_ok_r   <= tx_result.ok;
      tx_half_r <= tx_result.half;
      rx_ok_r   <= rx_result.ok;
      rx_half_r <= rx_result.half;
      tx_sel_r  <= invert_map(tx_result.sel);
      rx_sel_r  <= rx_result.sel;
      tx_map_r  <= map_indices(tx_result.sel);
      rx_map_r  <= map_indices(rx_result.sel);
    end
  end

  assign o_tx_ok   = tx_ok_r;
  assign o_tx_half = tx_half_r;
  assign o_rx_ok   = rx_ok_r;
  assign o_rx_half = rx_half_r;
  assign o_tx_map  = tx_map_r;
  assign o_rx_map  = rx_map_r;

  // --------------------------------------------------------------------------
  // Transmit multiplexers
  // --------------------------------------------------------------------------
  phy_words_t tx_word_nxt;
  phy_words_t tx_word_r;

  always_comb begin
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      word_t flit_word;
      flit_word = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (p >= SRC_OFFSET[s] && p - SRC_OFFSET[s] < NUM_DATA_LANES) begin
          flit_word |= i_tx_logical[p-SRC_OFFSET[s]] & {WORD_W{tx_sel_r[p][s]}};
        end
      end
      if (i_tx_pattern == PAT_FLIT && tx_sel_r[p] != '0) tx_word_nxt[p] = flit_word;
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
    !$past(i_load) && $past(i_rst_n) |-> $stable(rx_sel_r) && $stable(tx_sel_r))
    else $error("hsd_lane_map: map changed without a load");
  // verilog_format: on
`endif

endmodule
