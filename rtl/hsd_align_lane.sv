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
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic                i_enable,
    input  word_t               i_rx_word,
    input  logic                i_rx_valid,
    input  logic  [ TIME_W-1:0] i_time,
    output logic                o_locked,
    output logic                o_arrival_valid,
    output logic  [ TIME_W-1:0] o_arrival,
    input  logic  [DELAY_W-1:0] i_delay,
    output word_t               o_word,
    output logic                o_marker
);

  localparam int unsigned COMMAS_TO_LOCK = 4;
  localparam int unsigned COMMA_CNT_W = $clog2(COMMAS_TO_LOCK);
  localparam int unsigned GAP_W = $clog2(TBLOCK_WORDS);
  localparam int unsigned TAG_LSB = LANE_IDX_W + TBLOCK_COUNT_W;

  typedef enum logic [1:0] {
    LK_SEARCH  = 2'd0,
    LK_CONFIRM = 2'd1,
    LK_LOCKED  = 2'd2
  } lock_state_e;

  typedef struct packed {
    word_t word;
    logic  marker;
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
        end
      endcase
    end
  end

  assign o_locked = (lock_state_r == LK_LOCKED);

  // --------------------------------------------------------------------------
  // Word flags
  // --------------------------------------------------------------------------
  word_t aligned_r;
  logic  aligned_comma_r;
  logic  aligned_marker_r;
  logic  last_comma_r;
  logic  shift_valid_r;
  logic  block_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      shift_valid_r    <= 1'b0;
      aligned_comma_r  <= 1'b0;
      aligned_marker_r <= 1'b0;
      last_comma_r     <= 1'b0;
    end else begin
      shift_valid_r    <= cur_valid_r && prev_valid_r && o_locked;
      aligned_comma_r  <= shift_valid_r && (shift_r == COMMA_WORD);
      aligned_marker_r <= shift_valid_r && (shift_r == MARKER_WORD);
      last_comma_r     <= aligned_comma_r;
    end
  end

  always_ff @(posedge i_clk) begin
    aligned_r <= shift_r;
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
  tagged_word_t delay_r      [MAX_DELAY];
  tagged_word_t delay_in;
  tagged_word_t out_nxt;
  word_t        out_word_r;
  logic         out_marker_r;

  assign delay_in = '{word: aligned_r, marker: aligned_marker_r};

  always_ff @(posedge i_clk) begin
    delay_r[0] <= delay_in;
    for (int d = 1; d < MAX_DELAY; d++) delay_r[d] <= delay_r[d-1];
  end

  always_comb begin
    out_nxt = delay_in;
    for (int d = 1; d <= MAX_DELAY; d++) begin
      if (int'(i_delay) == d) out_nxt = delay_r[d-1];
    end
  end

  // The marker flags travel in the datapath copy of the delay line, so
  // invalidate them here on a restart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_marker_r <= 1'b0;
    end else begin
      out_marker_r <= out_nxt.marker && o_locked;
    end
  end

  always_ff @(posedge i_clk) begin
    out_word_r <= out_nxt.word;
  end

  assign o_word   = out_word_r;
  assign o_marker = out_marker_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_delay_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(i_delay) <= MAX_DELAY)
    else $error("hsd_align_lane: delay %0d out of range", i_delay);
  a_single_offset: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(hit_r))
    else $error("hsd_align_lane: comma matched at several offsets");
  // The restart goes in the antecedent, not in disable iff, because disable iff
  // sees current values and misses a pulse that ends on the edge it acts on.
  a_lock_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_locked && i_rst_n && !i_clear && i_enable |=> o_locked && $stable(offset_r))
    else $error("hsd_align_lane: lock or offset changed without a restart");
  a_arrival_after_lock: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arrival_valid |-> o_locked)
    else $error("hsd_align_lane: block arrival without lock");
  // verilog_format: on
`endif

endmodule
