// ============================================================================
// hsd_msg_unpack.sv : slot stream to packet headers and beats
// ============================================================================

module hsd_msg_unpack
  import hsd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Chunks of this protocol stream
    input logic   i_valid,
    input logic   i_short,
    input chunk_t i_slots,

    // First data slot of a beat, one cycle after its chunk, with its packet
    // header. A first slot that came with a clear is flagged apart.
    output logic  o_first_valid,
    output logic  o_first_cleared,
    output slot_t o_first_hdr,

    // Headers, one cycle after their chunk
    output logic  o_hdr_valid,
    output slot_t o_hdr,

    // Beats of four data slots, two cycles after their last slot
    output logic   o_beat_valid,
    output chunk_t o_beat,
    output slot_t  o_beat_hdr,
    output logic   o_beat_pkt_last
);

  localparam int unsigned CHUNK = SLOTS_PER_CHUNK;

  typedef logic [PKT_COUNT_W-1:0] count_t;
  typedef logic [1:0] pos_t;

  // ==========================================================================
  // Stage 1: slot roles
  // ==========================================================================

  // Every packet of this unit is at least five slots long, so a chunk holds
  // at most one header that is not a NOP and completes at most one beat.
  count_t             rem_r;
  pos_t               pos_r;
  slot_t              cur_hdr_r;

  count_t             rem_nxt;
  pos_t               pos_nxt;
  slot_t              cur_hdr_nxt;
  logic               hdr_found;
  slot_t              hdr_slot;
  logic   [CHUNK-1:0] data_mask;
  pos_t   [CHUNK-1:0] data_pos;
  logic               done_found;
  logic   [      1:0] done_idx;
  slot_t              done_hdr;
  logic               done_last;
  logic               bad_count;
  logic               first_found;
  slot_t              first_hdr;

  always_comb begin
    rem_nxt     = rem_r;
    pos_nxt     = pos_r;
    cur_hdr_nxt = cur_hdr_r;
    hdr_found   = 1'b0;
    hdr_slot    = NOP_SLOT;
    data_mask   = '0;
    data_pos    = '0;
    done_found  = 1'b0;
    done_idx    = '0;
    done_hdr    = cur_hdr_r;
    done_last   = 1'b0;
    bad_count   = 1'b0;
    first_found = 1'b0;
    first_hdr   = cur_hdr_r;

    for (int k = 0; k < CHUNK; k++) begin
      pkt_head_t head;
      head = pkt_head_t'(i_slots[k][PKT_FIELDS_LSB-1:0]);
      if (i_valid && (k < CHUNK - 1 || !i_short)) begin
        if (rem_nxt == '0) begin
          if (head.pkt_type != 4'd0) begin
            hdr_found   = 1'b1;
            hdr_slot    = i_slots[k];
            cur_hdr_nxt = i_slots[k];
            rem_nxt     = head.data_slots;
            bad_count   = (head.data_slots[1:0] != 2'd0) || (head.data_slots == '0);
          end
        end else begin
          data_mask[k] = 1'b1;
          data_pos[k]  = pos_nxt;
          rem_nxt      = rem_nxt - 1'b1;
          if (pos_nxt == 2'd0) begin
            first_found = 1'b1;
            first_hdr   = cur_hdr_nxt;
          end
          if (pos_nxt == 2'd3) begin
            done_found = 1'b1;
            done_idx   = 2'(k);
            done_hdr   = cur_hdr_nxt;
            done_last  = (rem_nxt == '0);
          end
          pos_nxt = pos_nxt + 1'b1;
        end
      end
    end
  end

  // A first slot is also reported from a clear cycle, so that a beat whose
  // first slot arrives with the clear is still counted as lost. The header is
  // registered here because a layout of this module alone cannot meet a path
  // from i_slots to an output port through logic.
  logic  first_valid_r;
  logic  first_cleared_r;
  slot_t first_hdr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r   <= 1'b0;
      first_cleared_r <= 1'b0;
      first_hdr_r     <= NOP_SLOT;
    end else begin
      first_valid_r   <= first_found && !i_clear;
      first_cleared_r <= first_found && i_clear;
      if (first_found) first_hdr_r <= first_hdr;
    end
  end

  assign o_first_valid   = first_valid_r;
  assign o_first_cleared = first_cleared_r;
  assign o_first_hdr     = first_hdr_r;

  logic               s1_hdr_valid_r;
  slot_t              s1_hdr_r;
  chunk_t             s1_slots_r;
  logic   [CHUNK-1:0] s1_data_mask_r;
  pos_t   [CHUNK-1:0] s1_data_pos_r;
  logic               s1_done_r;
  logic   [      1:0] s1_done_idx_r;
  slot_t              s1_done_hdr_r;
  logic               s1_done_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rem_r          <= '0;
      pos_r          <= '0;
      cur_hdr_r      <= NOP_SLOT;
      s1_hdr_valid_r <= 1'b0;
      s1_data_mask_r <= '0;
      s1_done_r      <= 1'b0;
    end else begin
      rem_r          <= rem_nxt;
      pos_r          <= pos_nxt;
      cur_hdr_r      <= cur_hdr_nxt;
      s1_hdr_valid_r <= hdr_found;
      s1_data_mask_r <= data_mask;
      s1_done_r      <= done_found;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_hdr_r       <= hdr_slot;
    s1_slots_r     <= i_slots;
    s1_data_pos_r  <= data_pos;
    s1_done_idx_r  <= done_idx;
    s1_done_hdr_r  <= done_hdr;
    s1_done_last_r <= done_last;
  end

  assign o_hdr_valid = s1_hdr_valid_r;
  assign o_hdr       = s1_hdr_r;

  // ==========================================================================
  // Stage 2: beat assembly
  // ==========================================================================

  chunk_t             asm_r;
  logic   [CHUNK-1:0] in_valid;
  logic   [CHUNK-1:0] in_before_done;
  chunk_t             in_slot;
  chunk_t             beat_nxt;

  always_comb begin
    in_valid       = '0;
    in_before_done = '0;
    in_slot        = '0;
    for (int k = 0; k < CHUNK; k++) begin
      if (s1_data_mask_r[k]) begin
        in_valid[s1_data_pos_r[k]]       = 1'b1;
        in_slot[s1_data_pos_r[k]]        = s1_slots_r[k];
        in_before_done[s1_data_pos_r[k]] = (2'(k) <= s1_done_idx_r);
      end
    end
    for (int p = 0; p < CHUNK; p++) begin
      beat_nxt[p] = (in_valid[p] && in_before_done[p]) ? in_slot[p] : asm_r[p];
    end
  end

  logic   beat_valid_r;
  chunk_t beat_r;
  slot_t  beat_hdr_r;
  logic   beat_last_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < CHUNK; p++) begin
      if (in_valid[p]) asm_r[p] <= in_slot[p];
    end
    if (s1_done_r) begin
      beat_r      <= beat_nxt;
      beat_hdr_r  <= s1_done_hdr_r;
      beat_last_r <= s1_done_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) beat_valid_r <= 1'b0;
    else beat_valid_r <= s1_done_r;
  end

  assign o_beat_valid    = beat_valid_r;
  assign o_beat          = beat_r;
  assign o_beat_hdr      = beat_hdr_r;
  assign o_beat_pkt_last = beat_last_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_head_count :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_clear) hdr_found |-> !bad_count)
  else $error("hsd_msg_unpack: header data-slot count is not a whole number of beats");
  a_nop_outside :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_clear)
    s1_done_r |-> s1_data_mask_r[s1_done_idx_r])
  else $error("hsd_msg_unpack: beat end on a slot that is not data");
  a_beat_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_clear) o_beat_valid |-> !$isunknown(
      o_beat_hdr
  ))
  else $error("hsd_msg_unpack: beat without a known header");
`endif

endmodule
