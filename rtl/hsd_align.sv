// ============================================================================
// hsd_align.sv : lane lock, lane deskew and module deskew
// ============================================================================

module hsd_align
  import hsd_pkg::*;
#(
    parameter int unsigned NUM_MODULES = 1,
    parameter int unsigned MAX_DELAY   = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_test_enable,
    input  phy_words_t   [NUM_MODULES-1:0] i_rx_word,
    input  phy_mask_t    [NUM_MODULES-1:0] i_rx_valid,
    input  logic                           i_search,
    input  phy_mask_t    [NUM_MODULES-1:0] i_lane_enable,
    output phy_mask_t    [NUM_MODULES-1:0] o_lane_locked,
    output phy_mask_t    [NUM_MODULES-1:0] o_lane_deskewed,
    output logic                           o_done,
    output module_skew_t                   o_module_skew,
    output logic                           o_module_skew_valid,
    output logic                           o_modules_apart,
    output logic                           o_modules_in_range,
    output phy_words_t   [NUM_MODULES-1:0] o_word,
    output phy_mask_t    [NUM_MODULES-1:0] o_marker,
    output phy_mask_t    [NUM_MODULES-1:0] o_valid,
    input  phy_words_t   [NUM_MODULES-1:0] i_mon_word,
    input  logic         [NUM_MODULES-1:0] i_move_active,
    input  lane_idx_t    [NUM_MODULES-1:0] i_move_lane,
    input  logic         [NUM_MODULES-1:0] i_move_down,
    input  logic         [NUM_MODULES-1:0] i_move_to_mon,
    input  logic         [NUM_MODULES-1:0] i_move_to_data,
    input  logic         [NUM_MODULES-1:0] i_move_commit,
    output phy_mask_t    [NUM_MODULES-1:0] o_move_room_down,
    output phy_mask_t    [NUM_MODULES-1:0] o_move_room_up,
    input  logic                           i_pm_idle,
    input  logic                           i_pm_gate,
    input  logic                           i_pm_wake,
    input  phy_mask_t    [NUM_MODULES-1:0] i_pm_lanes,
    output logic                           o_exit_comma,
    output logic                           o_exit_framed,
    output logic                           o_exit_marker,
    output logic                           o_exit_offset_err
);

  localparam int unsigned TIME_W = TBLOCK_COUNT_W + $clog2(TBLOCK_WORDS);
  localparam int unsigned DELAY_W = $clog2(MAX_DELAY + 1);
  localparam int unsigned COLLECT_CYCLES = 256;
  localparam int unsigned COLLECT_W = $clog2(COLLECT_CYCLES);
  localparam int unsigned TALLY_W = $clog2(NUM_PHY_LANES + 1);
  localparam int unsigned NUM_LANES = NUM_MODULES * NUM_PHY_LANES;
  localparam int unsigned MODULE_MAX_DELAY = 2 * MAX_DELAY;
  localparam int unsigned MODULE_DELAY_W = $clog2(MODULE_MAX_DELAY + 1);
  localparam int unsigned OFFSET_W = $clog2(WORD_W);
  localparam int unsigned MON_INDEX_W = OFFSET_W + 1;

  typedef logic [TIME_W-1:0] stamp_t;
  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [DELAY_W-1:0] delay_t;
  typedef logic [MON_INDEX_W-1:0] mon_index_t;
  typedef logic [NUM_LANES-1:0] lane_mask_t;
  typedef word_t [NUM_LANES-1:0] lane_words_t;
  typedef logic [MODULE_DELAY_W-1:0] module_delay_t;

  // --------------------------------------------------------------------------
  // Flat lane vectors
  // --------------------------------------------------------------------------
  // Lane 18m + l is lane l of module m in every vector below
  lane_words_t rx_word;
  lane_mask_t  rx_valid;
  lane_mask_t  lane_enable;
  lane_words_t mon_word;
  lane_mask_t  pm_lanes;

  assign rx_word     = i_rx_word;
  assign rx_valid    = i_rx_valid;
  assign lane_enable = i_lane_enable;
  assign mon_word    = i_mon_word;
  assign pm_lanes    = i_pm_lanes;

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  stamp_t                    time_r;
  lane_mask_t                lane_locked;
  lane_mask_t                arrival_valid;
  stamp_t                    arrival           [  NUM_LANES];
  delay_t                    lane_delay_r      [  NUM_LANES];
  logic       [OFFSET_W-1:0] lane_offset       [  NUM_LANES];
  lane_mask_t                lane_room_down;
  lane_mask_t                lane_room_up;
  lane_mask_t                move_sel;
  lane_mask_t                extra_load;
  word_t                     mon_shift_r       [NUM_MODULES];
  word_t                     mon_extra_r       [NUM_MODULES];
  logic                      mon_extra_marker_r[NUM_MODULES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Collection window
  // --------------------------------------------------------------------------
  // The window opens when the first lane of the link measures its arrival,
  // and not at the search, because the partner may start its training blocks
  // long after this side searches. A lane not measured when it closes is
  // left out.
  lane_mask_t                 measured;
  logic                       collect_open_r;
  logic       [COLLECT_W-1:0] collect_age_r;
  logic                       collect_closed_r;

  assign measured = arrival_valid & lane_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_search) begin
      collect_open_r   <= 1'b0;
      collect_age_r    <= '0;
      collect_closed_r <= 1'b0;
    end else begin
      if (measured != '0) collect_open_r <= 1'b1;
      if ((collect_open_r || measured != '0) && !collect_closed_r) begin
        collect_age_r <= collect_age_r + 1'b1;
        if (collect_age_r == COLLECT_W'(COLLECT_CYCLES - 1)) collect_closed_r <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Choice of the deskewed lanes
  // --------------------------------------------------------------------------
  // Every lane of a module is tried in turn as its latest lane, one try per
  // cycle from lane 0. A try counts the measured lanes that arrive 0 to
  // MAX_DELAY words before the tried lane, and the first try with the largest
  // count gives the module's deskewed lanes.
  logic       [NUM_MODULES-1:0] all_measured;
  logic       [NUM_MODULES-1:0] begun_r;
  logic       [NUM_MODULES-1:0] trying_r;
  lane_idx_t                    try_lane_r     [NUM_MODULES];
  lane_mask_t                   tried_set_r;
  stamp_t                       top_r          [NUM_MODULES];
  logic       [NUM_MODULES-1:0] top_ok_r;
  logic       [NUM_MODULES-1:0] top_valid_r;
  logic       [NUM_MODULES-1:0] top_last_r;
  lane_mask_t                   window_r;
  delay_t                       lag_r          [  NUM_LANES];
  stamp_t                       window_top_r   [NUM_MODULES];
  logic       [NUM_MODULES-1:0] window_valid_r;
  logic       [NUM_MODULES-1:0] window_last_r;
  tally_t                       tally_r        [NUM_MODULES];
  lane_mask_t                   tally_set_r;
  stamp_t                       tally_top_r    [NUM_MODULES];
  logic       [NUM_MODULES-1:0] tally_valid_r;
  logic       [NUM_MODULES-1:0] tally_last_r;
  tally_t                       best_tally_r   [NUM_MODULES];
  stamp_t                       best_top_r     [NUM_MODULES];
  lane_mask_t                   best_set_r;
  logic       [NUM_MODULES-1:0] chosen_r;
  logic       [NUM_MODULES-1:0] chosen_d1_r;
  logic       [NUM_MODULES-1:0] chosen_d2_r;

  always_comb begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      all_measured[m] = (lane_enable[m*NUM_PHY_LANES+:NUM_PHY_LANES] &
                         ~measured[m*NUM_PHY_LANES+:NUM_PHY_LANES]) == '0;
    end
  end

  // Start and tried lane
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (!i_rst_n || i_search) begin
        begun_r[m]    <= 1'b0;
        trying_r[m]   <= 1'b0;
        try_lane_r[m] <= '0;
      end else if (!begun_r[m]) begin
        if ((lane_enable != '0) && (all_measured[m] || collect_closed_r)) begin
          begun_r[m]  <= 1'b1;
          trying_r[m] <= 1'b1;
        end
      end else if (trying_r[m]) begin
        try_lane_r[m] <= try_lane_r[m] + 1'b1;
        if (try_lane_r[m] == lane_idx_t'(NUM_PHY_LANES - 1)) trying_r[m] <= 1'b0;
      end
    end
  end

  // The lanes measured at the start take part, and no later one
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (!i_rst_n || i_search) begin
        tried_set_r[m*NUM_PHY_LANES+:NUM_PHY_LANES] <= '0;
      end else if (!begun_r[m]) begin
        tried_set_r[m*NUM_PHY_LANES+:NUM_PHY_LANES] <= measured[m*NUM_PHY_LANES+:NUM_PHY_LANES];
      end
    end
  end

  // Tried lane, or the chosen latest lane once the tries are over
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      stamp_t candidate;
      logic   candidate_ok;
      candidate    = '0;
      candidate_ok = 1'b0;
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        if (try_lane_r[m] == lane_idx_t'(l)) begin
          candidate    = arrival[m*NUM_PHY_LANES+l];
          candidate_ok = tried_set_r[m*NUM_PHY_LANES+l];
        end
      end
      if (!i_rst_n || i_search) begin
        top_r[m]       <= '0;
        top_ok_r[m]    <= 1'b0;
        top_valid_r[m] <= 1'b0;
        top_last_r[m]  <= 1'b0;
      end else if (trying_r[m]) begin
        top_r[m]       <= candidate;
        top_ok_r[m]    <= candidate_ok;
        top_valid_r[m] <= 1'b1;
        top_last_r[m]  <= (try_lane_r[m] == lane_idx_t'(NUM_PHY_LANES - 1));
      end else begin
        top_r[m]       <= best_top_r[m];
        top_ok_r[m]    <= chosen_r[m];
        top_valid_r[m] <= 1'b0;
        top_last_r[m]  <= 1'b0;
      end
    end
  end

  // Lanes within the deskew range below the top. A lane arriving after the
  // top wraps to a large difference and is out.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_LANES; p++) begin
      stamp_t lag;
      logic   member;
      lag = top_r[p/NUM_PHY_LANES] - arrival[p];
      member = chosen_r[p/NUM_PHY_LANES] ? (best_set_r[p] && measured[p]) : tried_set_r[p];
      if (!i_rst_n || i_search) begin
        window_r[p] <= 1'b0;
      end else begin
        window_r[p] <= top_ok_r[p/NUM_PHY_LANES] && member && (lag <= stamp_t'(MAX_DELAY));
      end
      lag_r[p] <= delay_t'(lag);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (!i_rst_n || i_search) begin
        window_valid_r[m] <= 1'b0;
        window_last_r[m]  <= 1'b0;
        tally_valid_r[m]  <= 1'b0;
        tally_last_r[m]   <= 1'b0;
      end else begin
        window_valid_r[m] <= top_valid_r[m];
        window_last_r[m]  <= top_last_r[m];
        tally_valid_r[m]  <= window_valid_r[m];
        tally_last_r[m]   <= window_last_r[m];
      end
      window_top_r[m] <= top_r[m];
      tally_top_r[m]  <= window_top_r[m];
      tally_r[m]      <= tally_t'($countones(window_r[m*NUM_PHY_LANES+:NUM_PHY_LANES]));
    end
    tally_set_r <= window_r;
  end

  // Largest count
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MODULES; m++) begin
      if (!i_rst_n || i_search) begin
        best_tally_r[m]                            <= '0;
        best_top_r[m]                              <= '0;
        best_set_r[m*NUM_PHY_LANES+:NUM_PHY_LANES] <= '0;
        chosen_r[m]                                <= 1'b0;
        chosen_d1_r[m]                             <= 1'b0;
        chosen_d2_r[m]                             <= 1'b0;
      end else begin
        if (tally_valid_r[m] && tally_r[m] > best_tally_r[m]) begin
          best_tally_r[m] <= tally_r[m];
          best_top_r[m] <= tally_top_r[m];
          best_set_r[m*NUM_PHY_LANES+:NUM_PHY_LANES] <= tally_set_r[m*NUM_PHY_LANES+:NUM_PHY_LANES];
        end
        if (tally_valid_r[m] && tally_last_r[m]) chosen_r[m] <= 1'b1;
        chosen_d1_r[m] <= chosen_r[m];
        chosen_d2_r[m] <= chosen_d1_r[m];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Delays
  // --------------------------------------------------------------------------
  // The window of the chosen top is ready two cycles after the choice
  lane_mask_t deskewed_r;
  logic       lanes_ready_r;
  logic       done_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_LANES; p++) begin
      if (!i_rst_n || i_search) begin
        deskewed_r[p]   <= 1'b0;
        lane_delay_r[p] <= '0;
      end else if (chosen_d2_r[p/NUM_PHY_LANES] && window_r[p]) begin
        deskewed_r[p]   <= 1'b1;
        lane_delay_r[p] <= lag_r[p];
      end else begin
        deskewed_r[p]   <= 1'b0;
        lane_delay_r[p] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_search) begin
      lanes_ready_r <= 1'b0;
    end else begin
      lanes_ready_r <= (chosen_d2_r == '1);
    end
  end

  assign o_lane_locked = lane_locked;
  assign o_lane_deskewed = deskewed_r & lane_locked;
  assign o_done = done_r;

  // --------------------------------------------------------------------------
  // Lane clock gate
  // --------------------------------------------------------------------------
  // Lane outputs repeat their last value in every cycle after a gated one,
  // so held_r masks their flags.
  logic lane_clk;
  logic lane_clk_enable;
  logic held_r;

  assign lane_clk_enable = !i_pm_gate || !i_rst_n;

  hsd_clk_gate u_lane_gate (
      .i_clk        (i_clk),
      .i_enable     (lane_clk_enable),
      .i_test_enable(i_test_enable),
      .o_clk        (lane_clk)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= i_pm_gate;
    end
  end

  // --------------------------------------------------------------------------
  // Lane instances
  // --------------------------------------------------------------------------
  lane_words_t lane_word;
  lane_mask_t  lane_marker;
  lane_mask_t  lane_valid;
  lane_mask_t  lane_comma;
  lane_mask_t  lane_stray;

  for (genvar p = 0; p < NUM_LANES; p++) begin : g_lane
    localparam int unsigned M = p / NUM_PHY_LANES;

    hsd_align_lane #(
        .TIME_W   (TIME_W),
        .DELAY_W  (DELAY_W),
        .MAX_DELAY(MAX_DELAY)
    ) u_lane (
        .i_clk             (lane_clk),
        .i_rst_n           (i_rst_n),
        .i_clear           (i_search),
        .i_enable          (lane_enable[p]),
        .i_rx_word         (rx_word[p]),
        .i_rx_valid        (rx_valid[p]),
        .i_time            (time_r),
        .o_locked          (lane_locked[p]),
        .o_arrival_valid   (arrival_valid[p]),
        .o_arrival         (arrival[p]),
        .i_delay           (lane_delay_r[p]),
        .o_word            (lane_word[p]),
        .o_marker          (lane_marker[p]),
        .o_valid           (lane_valid[p]),
        .i_move_sel        (move_sel[p]),
        .i_move_active     (i_move_active[M]),
        .i_move_down       (i_move_down[M]),
        .i_move_to_mon     (i_move_to_mon[M]),
        .i_move_to_data    (i_move_to_data[M]),
        .i_move_commit     (i_move_commit[M]),
        .i_mon_shift       (mon_shift_r[M]),
        .i_mon_extra       (mon_extra_r[M]),
        .i_mon_extra_marker(mon_extra_marker_r[M]),
        .o_offset          (lane_offset[p]),
        .o_extra_load      (extra_load[p]),
        .o_room_down       (lane_room_down[p]),
        .o_room_up         (lane_room_up[p]),
        .o_comma           (lane_comma[p]),
        .o_comma_stray     (lane_stray[p])
    );
  end

  // --------------------------------------------------------------------------
  // Module skew and module delay lines
  // --------------------------------------------------------------------------
  lane_words_t line_word;
  lane_mask_t  line_marker;
  lane_mask_t  line_valid;

  if (NUM_MODULES == 1) begin : g_one_module
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_search) begin
        done_r <= 1'b0;
      end else begin
        done_r <= lanes_ready_r;
      end
    end

    assign line_word           = lane_word;
    assign line_marker         = lane_marker;
    assign line_valid          = lane_valid;
    assign o_module_skew       = '0;
    assign o_module_skew_valid = 1'b0;
    assign o_modules_apart     = 1'b0;
    assign o_modules_in_range  = 1'b0;

  end else begin : g_two_modules
    // The value of a module's latest lane is its arrival time minus 16 times
    // its block count, as for the lane skew, so the module skew is taken
    // modulo 4,096 words and never mistakes a gap of one block for none.
    module_delay_t                   module_delay_r     [NUM_MODULES];
    logic          [NUM_MODULES-1:0] module_seen_r;
    logic signed   [     TIME_W-1:0] module_gap_r;
    logic                            ready_r;
    logic                            gap_in_range;
    logic          [     TIME_W-1:0] skew_value_r;
    logic                            skew_valid_r;
    logic                            apart_r;
    logic                            modules_in_range_r;

    // Module gap
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_search) begin
        module_seen_r <= '0;
        module_gap_r  <= '0;
        ready_r       <= 1'b0;
      end else begin
        for (int m = 0; m < NUM_MODULES; m++) begin
          module_seen_r[m] <= |(deskewed_r[m*NUM_PHY_LANES+:NUM_PHY_LANES] &
                                lane_locked[m*NUM_PHY_LANES+:NUM_PHY_LANES]);
        end
        module_gap_r <= best_top_r[1] - best_top_r[0];
        ready_r      <= lanes_ready_r;
      end
    end

    assign gap_in_range = (module_gap_r >= -$signed(
        TIME_W'(MODULE_MAX_DELAY)
    )) && (module_gap_r <= $signed(
        TIME_W'(MODULE_MAX_DELAY)
    ));

    // Module delay and outcome
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_search) begin
        done_r             <= 1'b0;
        skew_value_r       <= '0;
        skew_valid_r       <= 1'b0;
        apart_r            <= 1'b0;
        modules_in_range_r <= 1'b0;
        module_delay_r[0]  <= '0;
        module_delay_r[1]  <= '0;
      end else begin
        done_r <= ready_r;
        if (ready_r) begin
          skew_value_r       <= '0;
          skew_valid_r       <= 1'b0;
          apart_r            <= 1'b0;
          modules_in_range_r <= 1'b0;
          module_delay_r[0]  <= '0;
          module_delay_r[1]  <= '0;
          if (module_seen_r == '1) begin
            skew_value_r       <= module_gap_r;
            skew_valid_r       <= 1'b1;
            apart_r            <= !gap_in_range;
            modules_in_range_r <= gap_in_range;
            if (gap_in_range && module_gap_r > 0) begin
              module_delay_r[0] <= MODULE_DELAY_W'(module_gap_r);
            end
            if (gap_in_range && module_gap_r < 0) begin
              module_delay_r[1] <= MODULE_DELAY_W'(-module_gap_r);
            end
          end
        end
      end
    end

    assign o_module_skew       = skew_value_r;
    assign o_module_skew_valid = skew_valid_r;
    assign o_modules_apart     = apart_r;
    assign o_modules_in_range  = modules_in_range_r;

    // Module delay lines
    for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module
      hsd_align_module #(
          .MAX_DELAY(MODULE_MAX_DELAY)
      ) u_module (
          .i_clk   (lane_clk),
          .i_rst_n (i_rst_n),
          .i_delay (module_delay_r[m]),
          .i_word  (lane_word[m*NUM_PHY_LANES+:NUM_PHY_LANES]),
          .i_marker(lane_marker[m*NUM_PHY_LANES+:NUM_PHY_LANES]),
          .i_valid (lane_valid[m*NUM_PHY_LANES+:NUM_PHY_LANES]),
          .o_word  (line_word[m*NUM_PHY_LANES+:NUM_PHY_LANES]),
          .o_marker(line_marker[m*NUM_PHY_LANES+:NUM_PHY_LANES]),
          .o_valid (line_valid[m*NUM_PHY_LANES+:NUM_PHY_LANES])
      );
    end
  end

  assign o_word = line_word;

  // --------------------------------------------------------------------------
  // Monitor window of the moving lane
  // --------------------------------------------------------------------------
  // The window holds the last two monitor words and bit 31 of the one before,
  // in step with the data windows of the lanes. Index j selects the word at
  // data offset j - 1, so 0 and 33 reach offsets -1 and 32.
  always_comb begin
    for (int p = 0; p < NUM_LANES; p++) begin
      move_sel[p] = (i_move_lane[p/NUM_PHY_LANES] == lane_idx_t'(p % NUM_PHY_LANES));
    end
  end

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_monitor
    word_t                     mon_selected;
    logic       [OFFSET_W-1:0] offset_selected;
    word_t                     mon_cur_r;
    word_t                     mon_prev_r;
    logic                      mon_old_bit_r;
    mon_index_t                mon_index_r;
    logic       [  2*WORD_W:0] mon_window;
    word_t                     mon_shift_nxt;

    always_comb begin
      mon_selected    = '0;
      offset_selected = '0;
      for (int l = 0; l < NUM_PHY_LANES; l++) begin
        if (move_sel[m*NUM_PHY_LANES+l]) begin
          mon_selected    = mon_word[m*NUM_PHY_LANES+l];
          offset_selected = lane_offset[m*NUM_PHY_LANES+l];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_move_active[m]) begin
        mon_cur_r     <= mon_selected;
        mon_prev_r    <= mon_cur_r;
        mon_old_bit_r <= mon_prev_r[WORD_W-1];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mon_index_r <= '0;
      end else if (i_move_active[m]) begin
        mon_index_r <= {1'b0, offset_selected} + (i_move_down[m] ? MON_INDEX_W'(2) : '0);
      end
    end

    assign mon_window = {mon_cur_r, mon_prev_r, mon_old_bit_r};

    always_comb begin
      mon_shift_nxt = mon_window[WORD_W-1:0];
      for (int j = 1; j <= WORD_W + 1; j++) begin
        if (int'(mon_index_r) == j) mon_shift_nxt = mon_window[j+:WORD_W];
      end
    end

    always_ff @(posedge i_clk) begin
      mon_shift_r[m] <= mon_shift_nxt;
    end

    // The word skipped by an up wrap waits here until it leaves the lane's
    // deskew buffer, at most MAX_DELAY cycles later
    always_ff @(posedge i_clk) begin
      if (extra_load[m*NUM_PHY_LANES+:NUM_PHY_LANES] != '0) begin
        mon_extra_r[m]        <= mon_shift_r[m];
        mon_extra_marker_r[m] <= (mon_shift_r[m] == MARKER_WORD);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Room for a move
  // --------------------------------------------------------------------------
  assign o_move_room_down = lane_room_down & deskewed_r & lane_locked;
  assign o_move_room_up   = lane_room_up & deskewed_r & lane_locked;

  // --------------------------------------------------------------------------
  // Exit block check
  // --------------------------------------------------------------------------
  // A block is good when every map lane shows the comma on o_word in one
  // cycle and the same count in the next. The marker follows the block with
  // count 0, so it is 16 x (count + 1) cycles after word 0 of a good block.
  typedef enum logic [1:0] {
    EX_OFF   = 2'd0,
    EX_WAKE  = 2'd1,
    EX_FRAME = 2'd2
  } exit_state_e;

  localparam int unsigned GAP_W = $clog2(TBLOCK_WORDS);
  localparam int unsigned WAIT_W = TBLOCK_COUNT_W + GAP_W;
  // The wait is loaded in the cycle after word 1 and the flag is registered
  localparam int unsigned MARKER_LEAD = 3;

  typedef logic [TBLOCK_COUNT_W-1:0] count_t;

  exit_state_e              exit_state_r;
  lane_mask_t               out_valid;
  lane_mask_t               comma_out;
  lane_mask_t               comma_out_r;
  count_t                   count_and;
  count_t                   count_or;
  logic                     block_good;
  logic        [WAIT_W-1:0] marker_wait_r;
  logic                     framed_r;
  logic                     force_marker_r;
  lane_mask_t               force_lanes_r;

  assign out_valid = line_valid & ~{NUM_LANES{held_r}};

  always_comb begin
    count_and = '1;
    count_or  = '0;
    for (int p = 0; p < NUM_LANES; p++) begin
      comma_out[p] = out_valid[p] && (line_word[p] == COMMA_WORD);
      if (pm_lanes[p]) begin
        count_and &= line_word[p][TBLOCK_COUNT_W-1:0];
        count_or |= line_word[p][TBLOCK_COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comma_out_r <= '0;
    end else begin
      comma_out_r <= comma_out;
    end
  end

  // Equal counts on every map lane: each bit is set on all of them or on none
  assign block_good = (exit_state_r == EX_WAKE) && (i_pm_lanes != '0) &&
      ((i_pm_lanes & ~(comma_out_r & out_valid)) == '0) && (count_and == count_or);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_pm_idle) begin
      exit_state_r   <= EX_OFF;
      marker_wait_r  <= '0;
      framed_r       <= 1'b0;
      force_marker_r <= 1'b0;
      force_lanes_r  <= '0;
    end else begin
      framed_r       <= 1'b0;
      force_marker_r <= 1'b0;
      force_lanes_r  <= '0;
      case (exit_state_r)
        EX_WAKE: begin
          if (block_good) begin
            exit_state_r  <= EX_FRAME;
            marker_wait_r <= {count_or, GAP_W'(TBLOCK_WORDS - MARKER_LEAD)};
            framed_r      <= 1'b1;
          end
        end
        EX_FRAME: begin
          marker_wait_r <= marker_wait_r - 1'b1;
          if (marker_wait_r == '0) begin
            exit_state_r   <= EX_OFF;
            force_marker_r <= 1'b1;
            force_lanes_r  <= pm_lanes;
          end
        end
        default: ;
      endcase
      if (i_pm_wake) exit_state_r <= EX_WAKE;
    end
  end

  // --------------------------------------------------------------------------
  // Commas away from the locked offset
  // --------------------------------------------------------------------------
  // A lane whose comma shows at another offset exactly one block after the
  // last time has slipped.
  lane_mask_t             stray;
  lane_mask_t             stray_armed_r;
  logic       [GAP_W-1:0] stray_age_r   [NUM_LANES];
  lane_mask_t             stray_repeat;
  logic                   offset_err_r;
  logic                   exit_comma_r;

  assign stray = lane_stray & lane_locked & pm_lanes & ~{NUM_LANES{held_r}};

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_LANES; p++) begin
      if (!i_rst_n || exit_state_r == EX_OFF) begin
        stray_armed_r[p] <= 1'b0;
        stray_age_r[p]   <= '0;
      end else if (stray[p]) begin
        stray_armed_r[p] <= 1'b1;
        stray_age_r[p]   <= '0;
      end else begin
        stray_age_r[p] <= stray_age_r[p] + 1'b1;
        if (stray_age_r[p] == '1) stray_armed_r[p] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_LANES; p++) begin
      stray_repeat[p] = stray[p] && stray_armed_r[p] && (stray_age_r[p] == '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_err_r <= 1'b0;
      exit_comma_r <= 1'b0;
    end else begin
      offset_err_r <= (exit_state_r != EX_OFF) && (stray_repeat != '0);
      exit_comma_r <= i_pm_idle && !held_r && ((lane_comma & pm_lanes) != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Outputs in idle
  // --------------------------------------------------------------------------
  // In idle the only marker is the one placed by the exit blocks, on every
  // map lane whether or not its word matched. The idle mask is registered so
  // that no input reaches o_marker through logic, and it therefore starts and
  // ends one cycle after i_pm_idle.
  logic       idle_r;
  lane_mask_t marker_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= i_pm_idle;
    end
  end

  assign marker_kept       = line_marker & ~{NUM_LANES{held_r || idle_r}};
  assign o_marker          = marker_kept | force_lanes_r;
  assign o_valid           = out_valid;
  assign o_exit_comma      = exit_comma_r;
  assign o_exit_framed     = framed_r;
  assign o_exit_marker     = force_marker_r;
  assign o_exit_offset_err = offset_err_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Cycles since the collection window opened
  localparam int unsigned END_CYCLES = COLLECT_CYCLES + NUM_PHY_LANES + 7 + (NUM_MODULES - 1);

  logic       [$clog2(END_CYCLES + 1)-1:0] since_first_r;
  lane_mask_t                              chosen_lanes;

  always_comb begin
    for (int p = 0; p < NUM_LANES; p++) chosen_lanes[p] = chosen_r[p/NUM_PHY_LANES];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_search || !collect_open_r) since_first_r <= '0;
    else if (int'(since_first_r) < END_CYCLES) since_first_r <= since_first_r + 1'b1;
  end

  // verilog_format: off
  a_deskew_needs_lock: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (o_lane_deskewed & ~o_lane_locked) == '0)
    else $error("hsd_align: deskewed lane without lock");
  a_done_holds: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_done && !i_search |=> o_done)
    else $error("hsd_align: done fell without a search");
  a_deskew_after_choice: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (o_lane_deskewed & ~chosen_lanes) == '0)
    else $error("hsd_align: lane deskewed before the choice of its module");
  a_end_bound: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    int'(since_first_r) >= END_CYCLES && i_lane_enable != '0 |-> o_done)
    else $error("hsd_align: alignment not ended %0d cycles after the first arrival", END_CYCLES);
  a_search_clears: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_search |=> !o_done && o_lane_deskewed == '0)
    else $error("hsd_align: search did not clear the deskew");
  // verilog_format: on
  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_move_checks
    // verilog_format: off
    a_move_stable: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_move_active[m] && $past(i_move_active[m]) |->
      $stable(i_move_lane[m]) && $stable(i_move_down[m]))
      else $error("hsd_align: move lane or direction changed during a move");
    a_move_pulses: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_move_to_mon[m] |-> i_move_active[m])
      else $error("hsd_align: switch to the monitor outside a move");
    // The skipped word of an up wrap is held in one register for the module
    a_commit_spacing: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_move_to_data[m] && i_move_commit[m] |=>
      !(i_move_to_data[m] && i_move_commit[m]) [*MAX_DELAY + 3])
      else $error("hsd_align: committed returns less than %0d cycles apart", MAX_DELAY + 4);
    a_move_lane_range: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_move_active[m] |-> int'(i_move_lane[m]) < NUM_PHY_LANES)
      else $error("hsd_align: move on lane %0d of module %0d", i_move_lane[m], m);
    // verilog_format: on
  end
  // verilog_format: off
  a_gate_in_idle: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_pm_gate |-> i_pm_idle)
    else $error("hsd_align: lane clock gated outside idle");
  a_wake_in_idle: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_pm_wake |-> i_pm_idle && !i_pm_gate)
    else $error("hsd_align: wake outside idle or with the lane clock gated");
  a_map_lanes_locked: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    exit_state_r != EX_OFF |-> (i_pm_lanes & ~o_lane_deskewed) == '0)
    else $error("hsd_align: exit check on a lane that is not deskewed");
  a_lanes_stable_in_idle: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_pm_idle && $past(i_pm_idle) |-> $stable(i_pm_lanes))
    else $error("hsd_align: map lanes changed in idle");
  a_framed_once: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_exit_framed |=> !o_exit_framed)
    else $error("hsd_align: two good exit blocks in a row");
  // verilog_format: on
  if (NUM_MODULES > 1) begin : g_module_checks
    // verilog_format: off
    a_one_module_delayed: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      g_two_modules.module_delay_r[0] == '0 || g_two_modules.module_delay_r[1] == '0)
      else $error("hsd_align: both modules delayed");
    a_delay_follows_skew: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_done && !o_modules_in_range |->
      g_two_modules.module_delay_r[0] == '0 && g_two_modules.module_delay_r[1] == '0)
      else $error("hsd_align: module delay without a skew in range");
    a_outcome_flags: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      !(o_modules_apart && o_modules_in_range) &&
      (o_modules_apart || o_modules_in_range) == o_module_skew_valid)
      else $error("hsd_align: module skew flags disagree");
    // verilog_format: on
  end
`endif

endmodule
