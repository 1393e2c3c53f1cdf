// ============================================================================
// hsd_rx_reorder.sv : receive sequence state and reorder buffer
// ============================================================================

module hsd_rx_reorder
  import hsd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_active,
    input  logic                            i_sel_mode,
    input  logic                            i_flit_end,
    input  logic                            i_good,
    input  seq_t                            i_seq,
    input  logic                            i_is_data,
    input  flit_tags_t                      i_tags,
    input  beat_t      [BEATS_PER_FLIT-1:0] i_flit,
    output logic                            o_accept,
    output logic                            o_advance,
    output logic                            o_direct,
    output logic                            o_gap,
    output logic                            o_null_at_e,
    output logic                            o_duplicate,
    output logic                            o_fallback,
    output logic                            o_fallback_start,
    output logic                            o_hole,
    output logic                            o_below_top,
    output logic                            o_held_any,
    output logic                            o_nofit_e,
    output seq_t                            o_expected,
    output logic                            o_ack_valid,
    output seq_t                            o_ack_seq,
    output logic                            o_rel_valid,
    output chunk_tag_e                      o_rel_tag,
    output logic                            o_rel_short,
    output beat_t                           o_rel_beat,
    output logic                            o_busy
);

  localparam int unsigned ENTRY_W = $clog2(REORDER_FLITS);
  localparam int unsigned ADDR_W = ENTRY_W + $clog2(BEATS_PER_FLIT);
  localparam int unsigned CHUNK3_W = 8 * HDR_BYTE;
  localparam beat_idx_t LAST_BEAT = beat_idx_t'(BEATS_PER_FLIT - 1);

  typedef logic [ENTRY_W-1:0] entry_idx_t;

  // ==========================================================================
  // Sequence state
  // ==========================================================================

  seq_t                           expected_r;
  seq_t                           release_r;
  logic       [REORDER_FLITS-1:0] held_r;
  flit_tags_t                     tags_r         [REORDER_FLITS];
  seq_t                           top_r;
  logic                           fallback_r;
  seq_t                           fallback_seq_r;
  logic                           ack_valid_r;
  seq_t                           ack_seq_r;
  logic                           rel_valid_r;
  logic                           rel_out_r;

  // ==========================================================================
  // Verdict
  // ==========================================================================

  seq_t                           ahead;
  seq_t                           span;
  entry_idx_t                     entry;
  logic                           data;
  logic                           behind;
  logic                           fits;
  logic                           is_held;
  logic                           held_at_e;
  logic                           release_go;
  logic                           busy;
  logic                           accept_gbn;
  logic                           accept_sel;
  logic                           hold;
  logic                           no_fit;
  logic                           advance;
  logic                           store;

  assign ahead            = i_seq - expected_r;
  assign span             = i_seq - release_r;
  assign entry            = i_seq[ENTRY_W-1:0];
  assign data             = i_good && i_is_data;
  assign behind           = ahead[SEQ_W-1];
  assign fits             = span < seq_t'(REORDER_FLITS);
  assign is_held          = held_r[entry];
  assign held_at_e        = held_r[expected_r[ENTRY_W-1:0]];
  assign release_go       = release_r != expected_r;
  assign busy             = release_go || rel_valid_r || rel_out_r;

  // Go-back-N waits for a release left over from a change of mode
  assign accept_gbn       = data && ahead == '0 && !busy;
  assign accept_sel       = data && ahead == '0 && fits && !is_held;
  assign no_fit           = data && !behind && !fits;
  assign hold             = data && !behind && fits && !is_held && ahead != '0 && !fallback_r;
  assign advance          = i_sel_mode && i_active && !fallback_r && held_at_e && !no_fit;
  assign store            = i_sel_mode && (accept_sel || hold);

  assign o_accept         = i_sel_mode ? accept_sel : accept_gbn;
  assign o_advance        = advance;
  assign o_direct         = !i_sel_mode && accept_gbn;
  assign o_fallback_start = i_sel_mode && !fallback_r && no_fit && ahead != '0;
  assign o_nofit_e        = i_sel_mode && !fallback_r && no_fit && ahead == '0;
  assign o_fallback       = fallback_r;

  // A null flit names the sender's next new number, at most 64 above E. In
  // go-back-N mode a number above E is a gap, and E itself shows that the
  // receiver has every flit sent.
  logic null_ahead;

  assign null_ahead  = i_good && !i_is_data && ahead != '0 && ahead <= seq_t'(REPLAY_FLITS);
  assign o_null_at_e = i_good && !i_is_data && ahead == '0;
  assign o_duplicate = data && behind;

  always_comb begin
    if (!i_sel_mode) o_gap = (data && !behind && !accept_gbn) || null_ahead;
    else
      o_gap = ((fallback_r || no_fit) && data && !behind && !accept_sel)
              || (fallback_r && null_ahead);
  end

  // ==========================================================================
  // Top of the numbers seen
  // ==========================================================================

  // One past the highest number shown by a flit above E or named by a null
  // flit. A hole is open while E is below it and flit E is not held, which
  // keeps a hole found by a null flit open until E passes it.
  seq_t top_seen;
  seq_t top_cand;
  logic cand_valid;

  assign cand_valid = i_sel_mode && ((data && !behind && ahead != '0) || null_ahead);
  assign top_cand   = i_is_data ? i_seq + 1'b1 : i_seq;

  always_comb begin
    top_seen = top_r;
    if (cand_valid && (top_cand - expected_r) > (top_r - expected_r)) top_seen = top_cand;
    if ((o_accept || advance) && top_seen == expected_r) top_seen = expected_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) top_r <= '0;
    else if (!i_active || !i_sel_mode) top_r <= expected_r;
    else top_r <= top_seen;
  end

  // Holes are judged on registers, one cycle behind the verdict
  assign o_below_top = i_sel_mode && !fallback_r && top_r != expected_r;
  assign o_hole      = o_below_top && !held_at_e;
  assign o_held_any  = held_r != '0;

  // ==========================================================================
  // Expected number, held flits and ack
  // ==========================================================================

  // E moves over at most one held flit per cycle. Release takes four cycles
  // per flit, so a wider step would buy nothing and cost a priority chain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      expected_r  <= '0;
      ack_valid_r <= 1'b0;
      ack_seq_r   <= '0;
    end else if (o_accept || advance) begin
      expected_r  <= expected_r + 1'b1;
      ack_valid_r <= 1'b1;
      ack_seq_r   <= expected_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_active || o_fallback_start) begin
      held_r <= '0;
    end else begin
      if (hold && i_sel_mode) held_r[entry] <= 1'b1;
      if (advance) held_r[expected_r[ENTRY_W-1:0]] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (store) tags_r[entry] <= i_tags;
  end

  // Selective rules resume once E reaches the flit that did not fit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || !i_sel_mode || !i_active) begin
      fallback_r     <= 1'b0;
      fallback_seq_r <= '0;
    end else if (o_fallback_start) begin
      fallback_r     <= 1'b1;
      fallback_seq_r <= i_seq;
    end else if (accept_sel && i_seq + 1'b1 == fallback_seq_r) begin
      fallback_r <= 1'b0;
    end
  end

  assign o_expected  = expected_r;
  assign o_ack_valid = ack_valid_r;
  assign o_ack_seq   = ack_seq_r;

  // ==========================================================================
  // Buffer writes
  // ==========================================================================

  // Beat k is written in cycle k after the verdict, which is the last cycle
  // in which the flit hold still has it at full width. The beat and entry
  // are chosen from registers alone, so that only the write enable waits
  // for the verdict.
  logic                    wr_busy_r;
  beat_idx_t               wr_idx_r;
  entry_idx_t              wr_entry_r;
  logic                    wr_en;
  beat_idx_t               wr_idx;
  entry_idx_t              wr_entry;
  logic       [ADDR_W-1:0] wr_addr;
  beat_t                   wr_beat;

  assign wr_en = store || wr_busy_r;
  assign wr_idx = i_flit_end ? '0 : wr_idx_r;
  assign wr_entry = i_flit_end ? entry : wr_entry_r;
  assign wr_addr = {wr_entry, wr_idx};

  always_comb begin
    wr_beat = i_flit[wr_idx];
    if (wr_idx == LAST_BEAT) wr_beat[BEAT_W-1:CHUNK3_W] = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_busy_r  <= 1'b0;
      wr_idx_r   <= '0;
      wr_entry_r <= '0;
    end else begin
      wr_busy_r  <= wr_en && wr_idx != LAST_BEAT;
      wr_idx_r   <= wr_idx + 1'b1;
      wr_entry_r <= wr_entry;
    end
  end

  // ==========================================================================
  // Release
  // ==========================================================================

  beat_idx_t               rel_idx_r;
  chunk_tag_e              rel_tag_r;
  logic                    rel_short_r;
  logic       [ADDR_W-1:0] rd_addr;
  flit_tags_t              rel_tags;

  assign rd_addr  = {release_r[ENTRY_W-1:0], rel_idx_r};
  assign rel_tags = tags_r[release_r[ENTRY_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      release_r   <= '0;
      rel_idx_r   <= '0;
      rel_valid_r <= 1'b0;
      rel_out_r   <= 1'b0;
      rel_tag_r   <= TAG_NONE;
      rel_short_r <= 1'b0;
    end else begin
      rel_valid_r <= release_go;
      rel_out_r   <= rel_valid_r;
      rel_tag_r   <= release_go ? rel_tags[rel_idx_r] : TAG_NONE;
      rel_short_r <= rel_idx_r == LAST_BEAT;
      if (release_go) rel_idx_r <= rel_idx_r + 1'b1;
      if (o_direct || (release_go && rel_idx_r == LAST_BEAT)) release_r <= release_r + 1'b1;
    end
  end

  hsd_ram_1r1w #(
      .DEPTH(REORDER_FLITS * BEATS_PER_FLIT),
      .WIDTH(BEAT_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (wr_en),
      .i_waddr(wr_addr),
      .i_wdata(wr_beat),
      .i_re   (release_go),
      .i_raddr(rd_addr),
      .o_rdata(o_rel_beat)
  );

  assign o_rel_valid = rel_valid_r;
  assign o_rel_tag   = rel_tag_r;
  assign o_rel_short = rel_short_r;
  assign o_busy      = busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  seq_t backlog;

  assign backlog = expected_r - release_r;

  a_window :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(backlog) <= REORDER_FLITS)
  else $error("hsd_rx_reorder: %0d flits accepted and not released", backlog);
  a_accept_one :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(o_accept && advance))
  else $error("hsd_rx_reorder: acceptance and advance in one cycle");
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) hold |-> !is_held)
  else $error("hsd_rx_reorder: flit held twice");
  a_store_gap :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) store |-> !wr_busy_r)
  else $error("hsd_rx_reorder: flit stored while the last one is written");
  a_gbn_quiet :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !i_sel_mode |-> held_r == '0)
  else $error("hsd_rx_reorder: flit held in go-back-N mode");
  a_fallback_empty :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) fallback_r |-> held_r == '0)
  else $error("hsd_rx_reorder: flit held during a fallback");

  // Selective receive cases
  cp_sel_hold :
  cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) store && hold);
  cp_sel_hole_by_null :
  cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_sel_mode && !fallback_r && null_ahead && held_r == '0);
  cp_sel_advance_held :
  cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) advance);
  cp_sel_fallback :
  cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_fallback_start);
  cp_sel_release_inactive :
  cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_sel_mode && release_go && !i_active);
`endif

endmodule
