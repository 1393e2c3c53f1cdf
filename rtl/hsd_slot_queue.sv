// ============================================================================
// hsd_slot_queue.sv : egress slot queue of one protocol stream
// ============================================================================

module hsd_slot_queue
  import hsd_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned ROWS  = DEPTH / SLOTS_PER_CHUNK,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Write side
    input  logic         i_wr_valid,
    input  logic   [2:0] i_wr_count,
    input  chunk_t       i_wr_slots,
    input  logic   [3:0] i_wr_end,
    output logic         o_wr_ready,

    // Chunk side
    output logic         o_chunk_valid,
    output logic         o_chunk_more,
    output logic   [2:0] o_chunk_count,
    output chunk_t       o_chunk_slots,
    input  logic         i_chunk_take,
    input  logic         i_chunk_short
);

  // Slot i of the queue sits in bank i mod 4 at row i / 4, so the read
  // window needs only three rows of each bank from the read row on.
  localparam int unsigned SLOT_WIN = 8;
  localparam int unsigned END_WIN = 11;
  localparam int unsigned CHUNK = SLOTS_PER_CHUNK;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // ==========================================================================
  // State
  // ==========================================================================

  slot_t              slot_mem_r    [ROWS] [CHUNK];
  logic   [CHUNK-1:0] end_mem_r     [ROWS];

  row_t               rd_row_r;
  logic   [      1:0] rd_off_r;
  row_t               wr_row_r;
  logic   [      1:0] wr_off_r;
  cnt_t               count_r;
  logic               wr_ready_r;
  logic   [      2:0] chunk_count_r;
  logic               chunk_more_r;
  chunk_t             chunk_slots_r;

  function automatic row_t row_add(input row_t row, input logic [1:0] step);
    logic [ROW_W:0] sum;
    sum = {1'b0, row} + (ROW_W + 1)'(step);
    if (sum >= (ROW_W + 1)'(ROWS)) sum = sum - (ROW_W + 1)'(ROWS);
    return sum[ROW_W-1:0];
  endfunction

  // ==========================================================================
  // Write and take amounts
  // ==========================================================================

  logic       wr_fire;
  logic [2:0] written;
  logic [2:0] consumed;
  cnt_t       count_nxt;

  assign wr_fire = i_wr_valid && wr_ready_r;
  assign written = wr_fire ? i_wr_count : 3'd0;

  // A short take leaves slot 3 for the next chunk
  always_comb begin
    consumed = 3'd0;
    if (i_chunk_take) begin
      if (i_chunk_short && (chunk_count_r == 3'd4)) consumed = 3'd3;
      else consumed = chunk_count_r;
    end
  end

  assign count_nxt = count_r + cnt_t'(written) - cnt_t'(consumed);

  // ==========================================================================
  // Storage write
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < CHUNK; b++) begin
      logic [1:0] k;
      row_t       row;
      k   = 2'(b) - wr_off_r;
      row = (2'(b) < wr_off_r) ? row_add(wr_row_r, 1) : wr_row_r;
      if (wr_fire && (k < written[1:0] || written[2])) begin
        slot_mem_r[row][b] <= i_wr_slots[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < ROWS; r++) end_mem_r[r] <= '0;
    end else begin
      for (int b = 0; b < CHUNK; b++) begin
        logic [1:0] k;
        row_t       row;
        k   = 2'(b) - wr_off_r;
        row = (2'(b) < wr_off_r) ? row_add(wr_row_r, 1) : wr_row_r;
        if (wr_fire && (k < written[1:0] || written[2])) begin
          end_mem_r[row][b] <= i_wr_end[k];
        end
      end
    end
  end

  // ==========================================================================
  // Read window
  // ==========================================================================

  // The window holds the slots from the read pointer on, including those
  // written in this cycle, so the offered chunk can be registered.
  slot_t [   CHUNK-1:0] bank_slot[4];
  logic  [   CHUNK-1:0] bank_end [4];
  slot_t [SLOT_WIN-1:0] win_slot;
  logic  [ END_WIN-1:0] win_end;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      for (int b = 0; b < CHUNK; b++) bank_slot[k][b] = slot_mem_r[row_add(rd_row_r, 2'(k))][b];
    end
    bank_slot[3] = {CHUNK{NOP_SLOT}};
    for (int k = 0; k < 4; k++) bank_end[k] = end_mem_r[row_add(rd_row_r, 2'(k))];
  end

  always_comb begin
    for (int i = 0; i < SLOT_WIN; i++) begin
      logic [3:0] pos;
      logic [3:0] wr_pos;
      pos    = 4'(rd_off_r) + 4'(i);
      wr_pos = 4'(i) - 4'(count_r);
      if (cnt_t'(i) < count_r) win_slot[i] = bank_slot[pos[3:2]][pos[1:0]];
      else if (count_r < cnt_t'(SLOT_WIN) && wr_pos < 4'(CHUNK))
        win_slot[i] = i_wr_slots[wr_pos[1:0]];
      else win_slot[i] = NOP_SLOT;
    end
    for (int i = 0; i < END_WIN; i++) begin
      logic [3:0] pos;
      logic [3:0] wr_pos;
      pos    = 4'(rd_off_r) + 4'(i);
      wr_pos = 4'(i) - 4'(count_r);
      if (cnt_t'(i) < count_r) win_end[i] = bank_end[pos[3:2]][pos[1:0]];
      else if (count_r < cnt_t'(END_WIN) && wr_pos < 4'(CHUNK)) win_end[i] = i_wr_end[wr_pos[1:0]];
      else win_end[i] = 1'b0;
    end
  end

  // ==========================================================================
  // Next offer
  // ==========================================================================

  // Padded to whole powers of two so that no index can leave the windows
  slot_t [2*SLOT_WIN-1:0] slot_pick;
  logic  [2*SLOT_WIN-1:0] end_pick;

  assign slot_pick = {{SLOT_WIN{NOP_SLOT}}, win_slot};
  assign end_pick  = {(2 * SLOT_WIN - END_WIN)'(0), win_end};

  // Fewer than four slots are offered only up to the last packet end, so a
  // packet never has padding inside it.
  logic   [      2:0] offer_nxt;
  logic               more_nxt;
  chunk_t             offer_slots_nxt;
  logic   [CHUNK-2:0] head_end;
  logic   [CHUNK-2:0] tail_end;
  cnt_t               tail_count;

  always_comb begin
    for (int j = 0; j < CHUNK - 1; j++) head_end[j] = end_pick[int'(consumed)+j];
    for (int j = 0; j < CHUNK - 1; j++) tail_end[j] = end_pick[int'(consumed)+CHUNK+j];

    offer_nxt = 3'd0;
    if (count_nxt >= cnt_t'(CHUNK)) offer_nxt = 3'd4;
    else if (count_nxt >= cnt_t'(3) && head_end[2]) offer_nxt = 3'd3;
    else if (count_nxt >= cnt_t'(2) && head_end[1]) offer_nxt = 3'd2;
    else if (count_nxt >= cnt_t'(1) && head_end[0]) offer_nxt = 3'd1;

    // Valid after the take of a full chunk, ignoring writes to come
    tail_count = count_nxt - cnt_t'(CHUNK);
    more_nxt   = 1'b0;
    if (offer_nxt == 3'd4) begin
      if (tail_count >= cnt_t'(CHUNK)) more_nxt = 1'b1;
      for (int j = 0; j < CHUNK - 1; j++) begin
        if (cnt_t'(j) < tail_count && tail_end[j]) more_nxt = 1'b1;
      end
    end

    for (int j = 0; j < CHUNK; j++) begin
      offer_slots_nxt[j] = (3'(j) < offer_nxt) ? slot_pick[int'(consumed)+j] : NOP_SLOT;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_row_r      <= '0;
      rd_off_r      <= '0;
      wr_row_r      <= '0;
      wr_off_r      <= '0;
      count_r       <= '0;
      wr_ready_r    <= 1'b0;
      chunk_count_r <= '0;
      chunk_more_r  <= 1'b0;
      chunk_slots_r <= '0;
    end else begin
      logic [2:0] rd_sum;
      logic [2:0] wr_sum;
      rd_sum = 3'(rd_off_r) + consumed;
      wr_sum = 3'(wr_off_r) + written;
      rd_off_r <= rd_sum[1:0];
      wr_off_r <= wr_sum[1:0];
      if (rd_sum[2]) rd_row_r <= row_add(rd_row_r, 1);
      if (wr_sum[2]) wr_row_r <= row_add(wr_row_r, 1);
      count_r       <= count_nxt;
      wr_ready_r    <= (count_nxt <= cnt_t'(DEPTH - CHUNK));
      chunk_count_r <= offer_nxt;
      chunk_more_r  <= more_nxt;
      chunk_slots_r <= offer_slots_nxt;
    end
  end

  assign o_wr_ready    = wr_ready_r;
  assign o_chunk_valid = (chunk_count_r != 3'd0);
  assign o_chunk_more  = chunk_more_r;
  assign o_chunk_count = chunk_count_r;
  assign o_chunk_slots = chunk_slots_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (DEPTH % CHUNK != 0 || DEPTH < 16) begin : g_bad_depth
    $error("hsd_slot_queue: DEPTH must be a multiple of 4 and at least 16");
  end

  // Larger queues must be built on the RAM wrapper
  if (DEPTH * SLOT_W > 4096) begin : g_too_deep
    $error("hsd_slot_queue: DEPTH above 32 needs a RAM wrapper");
  end

`ifndef SYNTHESIS
  a_wr_count :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_wr_valid |-> (i_wr_count != 3'd0) && (i_wr_count <= 3'd4))
  else $error("hsd_slot_queue: write count out of range");
  a_wr_end_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_wr_valid |-> ((i_wr_end >> i_wr_count) == 4'd0))
  else $error("hsd_slot_queue: packet end beyond the written slots");
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_chunk_take |-> o_chunk_valid)
  else $error("hsd_slot_queue: take without a chunk");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(count_r) <= DEPTH)
  else $error("hsd_slot_queue: count out of range");
  a_offer_present :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) cnt_t'(chunk_count_r) <= count_r)
  else $error("hsd_slot_queue: more slots offered than present");
  a_more_holds :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_chunk_take && o_chunk_more && !i_clear |=> o_chunk_valid)
  else $error("hsd_slot_queue: chunk_more broken");
  a_more_full :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_chunk_more |-> (chunk_count_r == 3'd4))
  else $error("hsd_slot_queue: chunk_more on a partial chunk");
`endif

endmodule
