// ============================================================================
// hsd_align.sv : lane lock and lane-to-lane deskew
// ============================================================================

module hsd_align
  import hsd_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  phy_words_t i_rx_word,
    input  phy_mask_t  i_rx_valid,
    input  logic       i_search,
    input  phy_mask_t  i_lane_enable,
    output phy_mask_t  o_lane_locked,
    output phy_mask_t  o_lane_deskewed,
    output logic       o_done,
    output phy_words_t o_word,
    output phy_mask_t  o_marker
);

  localparam int unsigned TIME_W = TBLOCK_COUNT_W + $clog2(TBLOCK_WORDS);
  localparam int unsigned MAX_DELAY = 8;
  localparam int unsigned DELAY_W = $clog2(MAX_DELAY + 1);
  localparam int unsigned SKEW_W = DELAY_W + 1;
  localparam int unsigned GROUPS = 3;
  localparam int unsigned GROUP_W = NUM_PHY_LANES / GROUPS;

  typedef logic [TIME_W-1:0] stamp_t;
  typedef logic signed [SKEW_W-1:0] skew_t;
  typedef logic [DELAY_W-1:0] delay_t;

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  stamp_t    time_r;
  phy_mask_t lane_locked;
  phy_mask_t arrival_valid;
  stamp_t    arrival       [NUM_PHY_LANES];
  delay_t    lane_delay_r  [NUM_PHY_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  for (genvar p = 0; p < NUM_PHY_LANES; p++) begin : g_lane
    hsd_align_lane #(
        .TIME_W   (TIME_W),
        .DELAY_W  (DELAY_W),
        .MAX_DELAY(MAX_DELAY)
    ) u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_clear        (i_search),
        .i_enable       (i_lane_enable[p]),
        .i_rx_word      (i_rx_word[p]),
        .i_rx_valid     (i_rx_valid[p]),
        .i_time         (time_r),
        .o_locked       (lane_locked[p]),
        .o_arrival_valid(arrival_valid[p]),
        .o_arrival      (arrival[p]),
        .i_delay        (lane_delay_r[p]),
        .o_word         (o_word[p]),
        .o_marker       (o_marker[p])
    );
  end

  // --------------------------------------------------------------------------
  // Reference arrival
  // --------------------------------------------------------------------------
  // The first lane to see a training block sets the reference, and every lane
  // is measured against it. Lanes more than MAX_DELAY words from the latest
  // lane are left out of the deskew.
  logic   ref_valid_r;
  stamp_t ref_arrival_r;
  stamp_t ref_candidate;

  always_comb begin
    ref_candidate = '0;
    for (int p = NUM_PHY_LANES - 1; p >= 0; p--) begin
      if (arrival_valid[p]) ref_candidate = arrival[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_search) begin
      ref_valid_r   <= 1'b0;
      ref_arrival_r <= '0;
    end else if (!ref_valid_r && |arrival_valid) begin
      ref_valid_r   <= 1'b1;
      ref_arrival_r <= ref_candidate;
    end
  end

  // --------------------------------------------------------------------------
  // Skew against the reference
  // --------------------------------------------------------------------------
  phy_mask_t in_range_r;
  skew_t     skew_r     [NUM_PHY_LANES];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      stamp_t difference;
      difference = arrival[p] - ref_arrival_r;
      if (!i_rst_n || i_search) begin
        in_range_r[p] <= 1'b0;
        skew_r[p]     <= '0;
      end else begin
        in_range_r[p] <= arrival_valid[p] && ref_valid_r && ($signed(
            difference
        ) >= -$signed(
            TIME_W'(MAX_DELAY)
        )) && ($signed(
            difference
        ) <= $signed(
            TIME_W'(MAX_DELAY)
        ));
        skew_r[p] <= skew_t'(difference);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Latest lane
  // --------------------------------------------------------------------------
  function automatic skew_t skew_max(input skew_t a, input logic a_ok, input skew_t b,
                                     input logic b_ok);
    if (!a_ok) return b;
    if (!b_ok) return a;
    return (a > b) ? a : b;
  endfunction

  skew_t     group_max_r   [       GROUPS];
  logic      group_ok_r    [       GROUPS];
  skew_t     latest_r;
  phy_mask_t in_range_d1_r;
  phy_mask_t in_range_d2_r;
  skew_t     skew_d1_r     [NUM_PHY_LANES];
  skew_t     skew_d2_r     [NUM_PHY_LANES];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      skew_t max_value;
      logic  max_ok;
      max_value = '0;
      max_ok    = 1'b0;
      for (int j = 0; j < GROUP_W; j++) begin
        max_value = skew_max(max_value, max_ok, skew_r[g*GROUP_W+j], in_range_r[g*GROUP_W+j]);
        max_ok    = max_ok || in_range_r[g*GROUP_W+j];
      end
      if (!i_rst_n || i_search) begin
        group_max_r[g] <= '0;
        group_ok_r[g]  <= 1'b0;
      end else begin
        group_max_r[g] <= max_value;
        group_ok_r[g]  <= max_ok;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    skew_t max_value;
    logic  max_ok;
    max_value = '0;
    max_ok    = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      max_value = skew_max(max_value, max_ok, group_max_r[g], group_ok_r[g]);
      max_ok    = max_ok || group_ok_r[g];
    end
    if (!i_rst_n || i_search) begin
      latest_r      <= '0;
      in_range_d1_r <= '0;
      in_range_d2_r <= '0;
    end else begin
      latest_r      <= max_value;
      in_range_d1_r <= in_range_r;
      in_range_d2_r <= in_range_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    skew_d1_r <= skew_r;
    skew_d2_r <= skew_d1_r;
  end

  // --------------------------------------------------------------------------
  // Delays
  // --------------------------------------------------------------------------
  phy_mask_t deskewed_r;
  logic      done_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      skew_t lag;
      lag = latest_r - skew_d2_r[p];
      if (!i_rst_n || i_search) begin
        deskewed_r[p]   <= 1'b0;
        lane_delay_r[p] <= '0;
      end else if (in_range_d2_r[p] && lag >= 0 && lag <= skew_t'(MAX_DELAY)) begin
        deskewed_r[p]   <= 1'b1;
        lane_delay_r[p] <= delay_t'(lag);
      end else begin
        deskewed_r[p]   <= 1'b0;
        lane_delay_r[p] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_search) begin
      done_r <= 1'b0;
    end else begin
      done_r <= (i_lane_enable != '0) && ((i_lane_enable & ~(deskewed_r & lane_locked)) == '0);
    end
  end

  assign o_lane_locked   = lane_locked;
  assign o_lane_deskewed = deskewed_r & lane_locked;
  assign o_done          = done_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_deskew_needs_lock: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_lane_deskewed & ~o_lane_locked) == '0)
    else $error("hsd_align: deskewed lane without lock");
  a_done_covers_enabled: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> ((i_lane_enable & ~o_lane_locked) == '0) || $changed(i_lane_enable))
    else $error("hsd_align: done with an enabled lane unlocked");
  a_search_clears: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_search |=> !o_done && o_lane_deskewed == '0)
    else $error("hsd_align: search did not clear the deskew");
  // verilog_format: on
`endif

endmodule
