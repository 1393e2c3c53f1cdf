// ============================================================================
// hsd_slot_queue_props.sv : slot queue order, offer and lookahead checks
// ============================================================================

module hsd_slot_queue_props
  import hsd_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned ROWS  = DEPTH / SLOTS_PER_CHUNK,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_clear,
    input logic               i_wr_valid,
    input logic   [      2:0] i_wr_count,
    input chunk_t             i_wr_slots,
    input logic   [      3:0] i_wr_end,
    input logic               o_wr_ready,
    input logic               o_chunk_valid,
    input logic               o_chunk_more,
    input logic   [      2:0] o_chunk_count,
    input chunk_t             o_chunk_slots,
    input logic               i_chunk_take,
    input logic               i_chunk_short,
    input logic   [CNT_W-1:0] count_r,
    input logic   [ROW_W-1:0] rd_row_r,
    input logic   [      1:0] rd_off_r,
    input logic   [ROW_W-1:0] wr_row_r,
    input logic   [      1:0] wr_off_r,
    input logic               wr_ready_r,
    input slot_t              slot_mem_r   [ROWS][SLOTS_PER_CHUNK],
    input logic   [      3:0] end_mem_r    [ROWS]
);

  // Slots are numbered in write order modulo twice the depth. The proof
  // writes each slot's own number into its low bits and compares only
  // those, which is sound because the queue never looks at slot contents.
  localparam int unsigned SEQ_W = $clog2(DEPTH) + 1;
  localparam int unsigned HISTORY = 2 ** SEQ_W;
`ifdef FORMAL
  localparam int unsigned CHECK_W = SEQ_W;
`else
  localparam int unsigned CHECK_W = SLOT_W;
`endif

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [CHECK_W-1:0] value_t;

  // ==========================================================================
  // Reference count of written and taken slots
  // ==========================================================================

  seq_t                 wr_seq_r;
  seq_t                 rd_seq_r;
  logic   [HISTORY-1:0] end_hist_r;
  value_t               value_hist_r[HISTORY];
  logic                 wr_fire;
  logic   [        2:0] written;
  logic   [        2:0] consumed;
  seq_t                 present;

  assign wr_fire = i_wr_valid && o_wr_ready;
  assign written = wr_fire ? i_wr_count : 3'd0;
  assign consumed = !i_chunk_take ? 3'd0 :
                    (i_chunk_short && (o_chunk_count == 3'd4)) ? 3'd3 : o_chunk_count;
  assign present = wr_seq_r - rd_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_seq_r <= '0;
      rd_seq_r <= '0;
    end else begin
      wr_seq_r <= wr_seq_r + seq_t'(written);
      rd_seq_r <= rd_seq_r + seq_t'(consumed);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SLOTS_PER_CHUNK; k++) begin
      if (3'(k) < written) begin
        end_hist_r[seq_t'(wr_seq_r+seq_t'(k))]   <= i_wr_end[k];
        value_hist_r[seq_t'(wr_seq_r+seq_t'(k))] <= i_wr_slots[k][CHECK_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Expected offer
  // ==========================================================================

  logic [2:0] offer_expected;
  logic       more_expected;
  logic [3:0] order_ok;
  logic [3:0] padding_ok;

  always_comb begin
    offer_expected = 3'd0;
    if (present >= seq_t'(4)) begin
      offer_expected = 3'd4;
    end else begin
      for (int j = 0; j < 3; j++) begin
        if (seq_t'(j) < present && end_hist_r[seq_t'(rd_seq_r+seq_t'(j))])
          offer_expected = 3'(j + 1);
      end
    end

    more_expected = (present >= seq_t'(8));
    for (int j = 4; j < 8; j++) begin
      if (seq_t'(j) < present && end_hist_r[seq_t'(rd_seq_r+seq_t'(j))]) more_expected = 1'b1;
    end
    if (present < seq_t'(4)) more_expected = 1'b0;

    for (int j = 0; j < SLOTS_PER_CHUNK; j++) begin
`ifdef FORMAL
      order_ok[j] = o_chunk_slots[j][CHECK_W-1:0] == value_t'(rd_seq_r + seq_t'(j));
`else
      order_ok[j] = o_chunk_slots[j][CHECK_W-1:0] == value_hist_r[seq_t'(rd_seq_r+seq_t'(j))];
`endif
      padding_ok[j] = o_chunk_slots[j][CHECK_W-1:0] == value_t'(NOP_SLOT);
    end
  end

  // Take of a chunk that promised another
  logic more_taken_r;

  always_ff @(posedge i_clk) begin
    more_taken_r <= i_rst_n && !i_clear && i_chunk_take && o_chunk_more;
  end

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always @(*) begin
    if (!started_r) assume (!i_rst_n);
    if (i_wr_valid) begin
      assume (i_wr_count != 3'd0 && i_wr_count <= 3'd4);
      assume ((i_wr_end >> i_wr_count) == 4'd0);
      for (int k = 0; k < SLOTS_PER_CHUNK; k++) begin
        assume (i_wr_slots[k][CHECK_W-1:0] == value_t'(wr_seq_r + seq_t'(k)));
      end
    end
    if (i_chunk_take) assume (o_chunk_valid);
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================

  always @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      p_present : assert (present <= seq_t'(DEPTH));
      p_offer : assert (o_chunk_count == offer_expected);
      p_more_exact : assert (o_chunk_more == more_expected);
      p_more_kept : assert (!more_taken_r || o_chunk_valid);
      for (int j = 0; j < SLOTS_PER_CHUNK; j++) begin
        assert ((3'(j) >= o_chunk_count) || order_ok[j]);
        assert ((3'(j) < o_chunk_count) || padding_ok[j]);
      end
    end
  end

  // Invariants of the pointers and the storage, which let the induction
  // close. Every held slot sits at its number modulo DEPTH, which holds
  // because the proof runs only at power-of-two depths.
  logic [DEPTH-1:0] stored_ok;

  always_comb begin
    for (int p = 0; p < DEPTH; p++) begin
      seq_t position;
      seq_t number;
      position = seq_t'(p) - seq_t'(rd_seq_r % seq_t'(DEPTH));
      position = position % seq_t'(DEPTH);
      number = rd_seq_r + position;
      stored_ok[p] = (position >= present) ||
                     ((slot_mem_r[p / SLOTS_PER_CHUNK][p % SLOTS_PER_CHUNK][CHECK_W-1:0] == number) &&
                      (end_mem_r[p / SLOTS_PER_CHUNK][p % SLOTS_PER_CHUNK] == end_hist_r[number]));
    end
  end

  always @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      h_count : assert (seq_t'(count_r) == present);
      h_read :
      assert ((seq_t'(rd_row_r) * seq_t'(SLOTS_PER_CHUNK) + seq_t'(rd_off_r)) ==
                       rd_seq_r % seq_t'(DEPTH));
      h_write :
      assert ((seq_t'(wr_row_r) * seq_t'(SLOTS_PER_CHUNK) + seq_t'(wr_off_r)) ==
                        wr_seq_r % seq_t'(DEPTH));
      h_ready : assert (!wr_ready_r || (count_r <= CNT_W'(DEPTH - SLOTS_PER_CHUNK)));
      h_stored : assert (&stored_ok);
    end
  end
`else
  // ==========================================================================
  // Properties for simulation
  // ==========================================================================

  a_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) present <= seq_t'(DEPTH))
  else $error("hsd_slot_queue_props: more slots held than DEPTH");
  a_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chunk_count == offer_expected)
  else $error("hsd_slot_queue_props: offer %0d, expected %0d", o_chunk_count, offer_expected);
  a_more_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_chunk_more == more_expected)
  else $error("hsd_slot_queue_props: chunk_more differs from the slots held");
  a_more_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chunk_take && o_chunk_more && !i_clear |=> o_chunk_valid)
  else $error("hsd_slot_queue_props: no chunk after the promise of chunk_more");
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chunk_valid |-> &(order_ok | ~((4'd1 << o_chunk_count) - 4'd1)))
  else $error("hsd_slot_queue_props: offered slot out of write order");
  a_padding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &(padding_ok | ((4'd1 << o_chunk_count) - 4'd1)))
  else $error("hsd_slot_queue_props: padding slot not NOP_SLOT");
`endif

endmodule

bind hsd_slot_queue hsd_slot_queue_props #(.DEPTH(DEPTH)) u_props (.*);
