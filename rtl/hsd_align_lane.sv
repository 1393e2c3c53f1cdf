// ============================================================================
// hsd_align_lane.sv : comma lock, word alignment and elastic delay
// ============================================================================

module hsd_align_lane
  import hsd_pkg::*;
#(
    parameter  int unsigned TIME_W    = 12,
    parameter  int unsigned DELAY_W   = 4,
    parameter  int unsigned MAX_DELAY = 8,
    localparam int unsigned OFFSET_W  = $clog2(WORD_W)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    input  logic                 i_enable,
    input  word_t                i_rx_word,
    input  logic                 i_rx_valid,
    input  logic  [  TIME_W-1:0] i_time,
    output logic                 o_locked,
    output logic                 o_arrival_valid,
    output logic  [  TIME_W-1:0] o_arrival,
    input  logic  [ DELAY_W-1:0] i_delay,
    output word_t                o_word,
    output logic                 o_marker,
    output logic                 o_valid,
    input  logic                 i_move_sel,
    input  logic                 i_move_active,
    input  logic                 i_move_down,
    input  logic                 i_move_to_mon,
    input  logic                 i_move_to_data,
    input  logic                 i_move_commit,
    input  word_t                i_mon_shift,
    input  word_t                i_mon_extra,
    input  logic                 i_mon_extra_marker,
    output logic  [OFFSET_W-1:0] o_offset,
    output logic                 o_extra_load,
    output logic                 o_room_down,
    output logic                 o_room_up,
    output logic                 o_comma,
    output logic                 o_comma_stray
);

  localparam int unsigned COMMAS_TO_LOCK = 4;
  localparam int unsigned COMMA_CNT_W = $clog2(COMMAS_TO_LOCK);
  localparam int unsigned GAP_W = $clog2(TBLOCK_WORDS);
  localparam int unsigned TAG_LSB = LANE_IDX_W + TBLOCK_COUNT_W;
  localparam int unsigned WRAP_STAGES = 3;
  localparam int unsigned ADJUST_W = DELAY_W + 1;
  localparam int unsigned SETTLE_CYCLES = MAX_DELAY + 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [1:0] {
    LK_SEARCH  = 2'd0,
    LK_CONFIRM = 2'd1,
    LK_LOCKED  = 2'd2
  } lock_state_e;

  typedef struct packed {
    word_t word;
    logic  marker;
    logic  valid;
  } tagged_word_t;

  // --------------------------------------------------------------------------
  // Two-word window
  // --------------------------------------------------------------------------
  word_t                cur_r;
  word_t                prev_r;
  logic                 cur_valid_r;
  logic                 prev_valid_r;
  logic  [2*WORD_W-1:0] window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r  <= 1'b0;
      prev_valid_r <= 1'b0;
    end else begin
      cur_valid_r  <= i_rx_valid && i_enable;
      prev_valid_r <= cur_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cur_r  <= i_rx_word;
    prev_r <= cur_r;
  end

  // The previous word holds the earlier bits on the wire
  assign window = {cur_r, prev_r};

  // --------------------------------------------------------------------------
  // Comma comparators at all offsets
  // --------------------------------------------------------------------------
  logic  [  WORD_W-1:0] hit_nxt;
  logic  [  WORD_W-1:0] hit_r;
  logic  [OFFSET_W-1:0] offset_r;
  word_t                shift_r;

  always_comb begin
    for (int k = 0; k < WORD_W; k++) begin
      hit_nxt[k] = (window[k+:WORD_W] == COMMA_WORD) && cur_valid_r && prev_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r <= window[{1'b0, offset_r}+:WORD_W];
  end

  // --------------------------------------------------------------------------
  // Eye-copy move
  // --------------------------------------------------------------------------
  logic                   use_mon_r;
  logic                   move_down_r;
  logic                   from_mon_r;
  logic                   move_start;
  logic                   move_return;
  logic                   move_commit;
  logic                   wrap_down;
  logic                   wrap_up;
  logic [WRAP_STAGES-1:0] wrap_down_r;
  logic [WRAP_STAGES-1:0] wrap_up_r;
  logic                   line_hold;
  logic                   line_double;

  assign move_start  = i_move_sel && i_move_active && i_move_to_mon && o_locked && !use_mon_r;
  assign move_return = use_mon_r && ((i_move_sel && i_move_to_data) || !i_move_active);
  assign move_commit = move_return && i_move_sel && i_move_to_data && i_move_commit;
  assign wrap_down   = move_commit && move_down_r && (offset_r == '1);
  assign wrap_up     = move_commit && !move_down_r && (offset_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_enable) begin
      use_mon_r   <= 1'b0;
      move_down_r <= 1'b0;
      from_mon_r  <= 1'b0;
      wrap_down_r <= '0;
      wrap_up_r   <= '0;
    end else begin
      if (move_start) begin
        use_mon_r   <= 1'b1;
        move_down_r <= i_move_down;
      end else if (move_return) begin
        use_mon_r <= 1'b0;
      end
      from_mon_r  <= use_mon_r;
      wrap_down_r <= {wrap_down_r[WRAP_STAGES-2:0], wrap_down};
      wrap_up_r   <= {wrap_up_r[WRAP_STAGES-2:0], wrap_up};
    end
  end

  // A wrap reaches the deskew buffer with the first word of the new framing
  assign line_hold    = wrap_down_r[WRAP_STAGES-1];
  assign line_double  = wrap_up_r[WRAP_STAGES-1];
  assign o_extra_load = wrap_up_r[WRAP_STAGES-2];

  // --------------------------------------------------------------------------
  // Lock
  // --------------------------------------------------------------------------
  lock_state_e                   lock_state_r;
  logic        [COMMA_CNT_W-1:0] commas_r;
  logic        [      GAP_W-1:0] gap_r;
  logic                          hit_any;
  logic        [   OFFSET_W-1:0] hit_offset;
  logic                          hit_expected;

  always_comb begin
    hit_offset = '0;
    for (int k = WORD_W - 1; k >= 0; k--) begin
      if (hit_r[k]) hit_offset = OFFSET_W'(k);
    end
  end

  assign hit_any      = |hit_r;
  assign hit_expected = hit_r[offset_r] && (gap_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_enable) begin
      lock_state_r <= LK_SEARCH;
      offset_r     <= '0;
      commas_r     <= '0;
      gap_r        <= '0;
    end else begin
      gap_r <= gap_r + 1'b1;
      case (lock_state_r)
        LK_SEARCH: begin
          if (hit_any) begin
            lock_state_r <= LK_CONFIRM;
            offset_r     <= hit_offset;
            commas_r     <= COMMA_CNT_W'(1);
            gap_r        <= '0;
          end
        end
        LK_CONFIRM: begin
          if (hit_expected) begin
            commas_r <= commas_r + 1'b1;
            gap_r    <= '0;
            if (commas_r == COMMA_CNT_W'(COMMAS_TO_LOCK - 1)) lock_state_r <= LK_LOCKED;
          end else if (gap_r == '1) begin
            // Missed the expected comma: start again from any comma seen now
            lock_state_r <= hit_any ? LK_CONFIRM : LK_SEARCH;
            offset_r     <= hit_offset;
            commas_r     <= COMMA_CNT_W'(1);
            gap_r        <= '0;
          end
        end
        default: begin
          gap_r <= '0;
          if (move_commit) offset_r <= move_down_r ? offset_r + 1'b1 : offset_r - 1'b1;
        end
      endcase
    end
  end

  assign o_locked = (lock_state_r == LK_LOCKED);
  assign o_offset = offset_r;

  // --------------------------------------------------------------------------
  // Word flags
  // --------------------------------------------------------------------------
  word_t aligned_r;
  logic  aligned_comma_r;
  logic  aligned_marker_r;
  logic  last_comma_r;
  logic  shift_valid_r;
  logic  block_start;
  word_t picked;

  assign picked = from_mon_r ? i_mon_shift : shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      shift_valid_r    <= 1'b0;
      aligned_comma_r  <= 1'b0;
      aligned_marker_r <= 1'b0;
      last_comma_r     <= 1'b0;
    end else begin
      shift_valid_r    <= cur_valid_r && prev_valid_r && o_locked;
      aligned_comma_r  <= shift_valid_r && (picked == COMMA_WORD);
      aligned_marker_r <= shift_valid_r && (picked == MARKER_WORD);
      last_comma_r     <= aligned_comma_r;
    end
  end

  always_ff @(posedge i_clk) begin
    aligned_r <= picked;
  end

  // Commas for the exit check. hit_r is one-hot, so a comma away from the
  // locked offset is any other bit.
  assign o_comma       = hit_any;
  assign o_comma_stray = hit_any && !hit_r[offset_r];

  // Received valid of the word: at offset 0 the word lies in the previous
  // received word alone
  logic shift_rx_valid_r;
  logic aligned_rx_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      shift_rx_valid_r   <= 1'b0;
      aligned_rx_valid_r <= 1'b0;
    end else begin
      shift_rx_valid_r   <= prev_valid_r && (cur_valid_r || offset_r == '0);
      aligned_rx_valid_r <= shift_rx_valid_r;
    end
  end

  // --------------------------------------------------------------------------
  // Block arrival time
  // --------------------------------------------------------------------------
  // Word 1 of a training block arrives at i_time; block count c was sent
  // TBLOCK_WORDS * c words after block 0, so the arrival of block 0 is
  // common to every lane with the same skew. The count wraps exactly when
  // the subtraction does. Two blocks in a row must agree before the arrival
  // is taken, so a bit error in one block count cannot set a wrong delay.
  logic                      arrival_valid_r;
  logic                      seen_valid_r;
  logic [        TIME_W-1:0] seen_r;
  logic [        TIME_W-1:0] arrival_r;
  logic [        TIME_W-1:0] block_zero;
  logic [TBLOCK_COUNT_W-1:0] block_count;

  assign block_count = aligned_r[TBLOCK_COUNT_W-1:0];
  assign block_start = last_comma_r && (aligned_r[WORD_W-1:TAG_LSB] == TBLOCK_TAG);
  assign block_zero  = i_time - TIME_W'({block_count, GAP_W'(0)});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_enable) begin
      arrival_valid_r <= 1'b0;
      seen_valid_r    <= 1'b0;
      seen_r          <= '0;
      arrival_r       <= '0;
    end else if (block_start && !arrival_valid_r) begin
      seen_valid_r <= 1'b1;
      seen_r       <= block_zero;
      if (seen_valid_r && seen_r == block_zero) begin
        arrival_valid_r <= 1'b1;
        arrival_r       <= block_zero;
      end
    end
  end

  assign o_arrival_valid = arrival_valid_r;
  assign o_arrival       = arrival_r;

  // --------------------------------------------------------------------------
  // Elastic delay
  // --------------------------------------------------------------------------
  tagged_word_t                delay_r          [MAX_DELAY];
  tagged_word_t                delay_in;
  tagged_word_t                tap_word;
  tagged_word_t                out_nxt;
  word_t                       out_word_r;
  logic                        out_marker_r;
  logic                        out_valid_r;
  logic signed  [ADJUST_W-1:0] adjust_r;
  logic signed  [ADJUST_W-1:0] tap_sum;
  logic         [ DELAY_W-1:0] tap;
  logic         [ DELAY_W-1:0] wrap_age_r;
  logic                        insert_pending_r;
  logic                        drop_pending_r;
  logic                        insert_now;
  logic                        drop_now;
  logic                        aligned_valid_r;
  logic                        extra_valid_r;

  assign delay_in = '{word: aligned_r, marker: aligned_marker_r, valid: aligned_rx_valid_r};

  always_ff @(posedge i_clk) begin
    delay_r[0] <= delay_in;
    for (int d = 1; d < MAX_DELAY; d++) delay_r[d] <= delay_r[d-1];
  end

  assign tap_sum = $signed({1'b0, i_delay}) + adjust_r;
  assign tap     = DELAY_W'(tap_sum);

  always_comb begin
    tap_word = delay_in;
    for (int d = 1; d <= MAX_DELAY; d++) begin
      if (int'(tap) == d) tap_word = delay_r[d-1];
    end
  end

  // Wrap at the buffer output
  // The first word of the new framing enters the buffer in the wrap cycle and
  // reaches the tap as many cycles later as the delay. A down wrap moves the
  // tap one word nearer the input one cycle before that, so the repeated word
  // is never selected. An up wrap sends the skipped monitor word in its place
  // and moves the tap one word further, so it is selected again next cycle.
  assign insert_now = (line_double && tap == '0) || (insert_pending_r && wrap_age_r == tap);
  assign drop_now   = (line_hold && int'(tap) == 1) ||
      (drop_pending_r && int'(wrap_age_r) + 1 == int'(tap));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !o_locked) begin
      adjust_r         <= '0;
      wrap_age_r       <= '0;
      insert_pending_r <= 1'b0;
      drop_pending_r   <= 1'b0;
      aligned_valid_r  <= 1'b0;
      extra_valid_r    <= 1'b0;
    end else begin
      if (line_double || line_hold) wrap_age_r <= DELAY_W'(1);
      else if (insert_pending_r || drop_pending_r) wrap_age_r <= wrap_age_r + 1'b1;
      insert_pending_r <= (line_double || insert_pending_r) && !insert_now;
      drop_pending_r   <= (line_hold || drop_pending_r) && !drop_now;
      aligned_valid_r  <= shift_valid_r;
      if (line_double) extra_valid_r <= aligned_valid_r;
      if (insert_now) adjust_r <= adjust_r + 1'b1;
      else if (drop_now) adjust_r <= adjust_r - 1'b1;
    end
  end

  always_comb begin
    out_nxt = tap_word;
    if (insert_now) begin
      out_nxt.word   = i_mon_extra;
      out_nxt.marker = i_mon_extra_marker && (line_double ? aligned_valid_r : extra_valid_r);
      out_nxt.valid  = line_double ? aligned_valid_r : extra_valid_r;
    end
  end

  // The marker and valid flags travel in the datapath copy of the delay
  // line, so invalidate them here on a restart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_marker_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      out_marker_r <= out_nxt.marker && o_locked;
      out_valid_r  <= out_nxt.valid && o_locked;
    end
  end

  always_ff @(posedge i_clk) begin
    out_word_r <= out_nxt.word;
  end

  assign o_word   = out_word_r;
  assign o_marker = out_marker_r;
  assign o_valid  = out_valid_r;

  // --------------------------------------------------------------------------
  // Room for a move
  // --------------------------------------------------------------------------
  logic                room_down_r;
  logic                room_up_r;
  logic                move_idle;
  logic [SETTLE_W-1:0] settle_r;

  // Room returns only once a wrap has left the deskew buffer, at a fixed time
  // after every return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      settle_r <= '0;
    end else if (move_return) begin
      settle_r <= SETTLE_W'(SETTLE_CYCLES);
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  assign move_idle = !use_mon_r && (settle_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      room_down_r <= 1'b0;
      room_up_r   <= 1'b0;
    end else begin
      room_down_r <= o_locked && move_idle && ((offset_r != '1) || (tap != '0));
      room_up_r   <= o_locked && move_idle && ((offset_r != '0) || (int'(tap) < MAX_DELAY));
    end
  end

  assign o_room_down = room_down_r;
  assign o_room_up   = room_up_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_delay_range: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    int'(i_delay) <= MAX_DELAY)
    else $error("hsd_align_lane: delay %0d out of range", i_delay);
  a_tap_range: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    tap_sum >= 0 && tap_sum <= ADJUST_W'(MAX_DELAY))
    else $error("hsd_align_lane: delay %0d with adjustment %0d out of range", i_delay, adjust_r);
  a_settled: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    move_idle |-> !insert_pending_r && !drop_pending_r && wrap_up_r == '0 && wrap_down_r == '0)
    else $error("hsd_align_lane: room shown before a wrap left the buffer");
  a_one_wrap: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !((line_hold || line_double) && (insert_pending_r || drop_pending_r)))
    else $error("hsd_align_lane: wrap while the last one is still in the buffer");
  a_commit_on_monitor: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_move_sel && i_move_to_data && i_move_commit && i_move_active && !i_clear && o_locked |->
    use_mon_r)
    else $error("hsd_align_lane: committed return without a switch to the monitor");
  a_single_offset: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $onehot0(hit_r))
    else $error("hsd_align_lane: comma matched at several offsets");
  // The restart goes in the antecedent, not in disable iff, because disable iff
  // sees current values and misses a pulse that ends on the edge it acts on.
  a_lock_stable: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_locked && i_rst_n && !i_clear && i_enable && !move_commit |=> o_locked && $stable(offset_r))
    else $error("hsd_align_lane: lock or offset changed without a restart");
  a_arrival_after_lock: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_arrival_valid |-> o_locked)
    else $error("hsd_align_lane: block arrival without lock");
  // verilog_format: on
`endif

endmodule
