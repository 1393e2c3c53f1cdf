// ============================================================================
// hsd_axi_parse.sv : AXI slot stream parser
// ============================================================================

module hsd_axi_parse
  import hsd_pkg::*;
  import hsd_axi_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Ingress chunks
    input logic       i_ing_valid,
    input chunk_tag_e i_ing_tag,
    input logic       i_ing_short,
    input chunk_t     i_ing_chunk,

    // Single-slot packets, compacted lanes
    output logic     [                2:0] o_aw_count,
    output axi_req_t [SLOTS_PER_CHUNK-1:0] o_aw_req,
    output logic     [                2:0] o_ar_count,
    output axi_req_t [SLOTS_PER_CHUNK-1:0] o_ar_req,
    output logic     [                2:0] o_b_count,
    output axi_b_t   [SLOTS_PER_CHUNK-1:0] o_b,

    // Write data beats to the manager
    output logic    o_w_valid,
    output data_t   o_w_data,
    output w_side_t o_w_side,

    // Read data beats to the subordinate
    output logic    o_r_valid,
    output data_t   o_r_data,
    output r_side_t o_r_side,

    // Write-class slots freed at parse time
    output logic [2:0] o_wr_ret
);

  localparam int unsigned CHUNK = SLOTS_PER_CHUNK;
  localparam int unsigned SEQ_N = 2 * CHUNK - 1;

  typedef enum logic [2:0] {
    KIND_NONE  = 3'd0,
    KIND_HEAD  = 3'd1,
    KIND_STRB  = 3'd2,
    KIND_WDATA = 3'd3,
    KIND_RDATA = 3'd4
  } kind_e;

  // ==========================================================================
  // Stage 1: slot classification
  // ==========================================================================

  logic     [PKT_COUNT_W-1:0] rem_r;
  axi_pkt_e                   cur_r;
  logic     [            3:0] strb_rem_r;
  logic                       c_valid_r;
  chunk_t                     c_slots_r;
  kind_e    [      CHUNK-1:0] c_kind_r;

  logic     [PKT_COUNT_W-1:0] rem_nxt;
  axi_pkt_e                   cur_nxt;
  logic     [            3:0] strb_rem_nxt;
  kind_e    [      CHUNK-1:0] kind;
  logic                       take;

  assign take = i_ing_valid && (i_ing_tag == TAG_AXI) && !i_clear;

  // Each slot is a header when the previous packet has no data slots left.
  // Only the common head and the strobe slot count are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    pkt_head_t head;
    w_head_t   w_head;
    rem_nxt      = rem_r;
    cur_nxt      = cur_r;
    strb_rem_nxt = strb_rem_r;
    for (int k = 0; k < CHUNK; k++) begin
      kind[k] = KIND_NONE;
      w_head  = w_head_t'(i_ing_chunk[k]);
      head    = w_head.head;
      if (take && !(i_ing_short && k == CHUNK - 1)) begin
        if (rem_nxt == '0) begin
          kind[k]      = (head.pkt_type == AXI_PKT_NOP) ? KIND_NONE : KIND_HEAD;
          rem_nxt      = head.data_slots;
          cur_nxt      = axi_pkt_e'(head.pkt_type);
          strb_rem_nxt = (head.pkt_type == AXI_PKT_W) ? w_head.seg.strb_slots : 4'd0;
        end else begin
          rem_nxt = rem_nxt - 1'b1;
          if (cur_nxt == AXI_PKT_W) begin
            if (strb_rem_nxt != 4'd0) begin
              kind[k]      = KIND_STRB;
              strb_rem_nxt = strb_rem_nxt - 1'b1;
            end else begin
              kind[k] = KIND_WDATA;
            end
          end else if (cur_nxt == AXI_PKT_R) begin
            kind[k] = KIND_RDATA;
          end
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rem_r      <= '0;
      cur_r      <= AXI_PKT_NOP;
      strb_rem_r <= '0;
      c_valid_r  <= 1'b0;
      c_kind_r   <= '{default: KIND_NONE};
    end else begin
      rem_r      <= rem_nxt;
      cur_r      <= cur_nxt;
      strb_rem_r <= strb_rem_nxt;
      c_valid_r  <= take;
      c_kind_r   <= kind;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) c_slots_r <= i_ing_chunk;
  end

  // ==========================================================================
  // Stage 2: headers
  // ==========================================================================

  logic     [      2:0] aw_count;
  axi_req_t [CHUNK-1:0] aw_req;
  logic     [      2:0] ar_count;
  axi_req_t [CHUNK-1:0] ar_req;
  logic     [      2:0] b_count;
  axi_b_t   [CHUNK-1:0] b_lane;
  logic                 w_head_seen;
  w_seg_t               w_head_seg;
  logic                 r_head_seen;
  r_seg_t               r_head_seg;
  logic     [      2:0] strb_count;
  slot_t    [CHUNK-1:0] strb_slot;

  // Each slot is read through the view of every header type, and each type
  // uses only its own fields of its view.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    pkt_head_t head;
    req_head_t req_head;
    b_head_t   b_head;
    w_head_t   w_head;
    r_head_t   r_head;
    aw_count    = '0;
    ar_count    = '0;
    b_count     = '0;
    aw_req      = '0;
    ar_req      = '0;
    b_lane      = '0;
    w_head_seen = 1'b0;
    w_head_seg  = '0;
    r_head_seen = 1'b0;
    r_head_seg  = '0;
    strb_count  = '0;
    strb_slot   = '0;
    for (int k = 0; k < CHUNK; k++) begin
      head     = c_slots_r[k][PKT_FIELDS_LSB-1:0];
      req_head = c_slots_r[k];
      b_head   = c_slots_r[k];
      w_head   = c_slots_r[k];
      r_head   = c_slots_r[k];
      if (c_valid_r && c_kind_r[k] == KIND_HEAD) begin
        case (head.pkt_type)
          AXI_PKT_AW: begin
            aw_req[aw_count[1:0]] = req_head.req;
            aw_count              = aw_count + 1'b1;
          end
          AXI_PKT_AR: begin
            ar_req[ar_count[1:0]] = req_head.req;
            ar_count              = ar_count + 1'b1;
          end
          AXI_PKT_B: begin
            b_lane[b_count[1:0]] = b_head.b;
            b_count              = b_count + 1'b1;
          end
          AXI_PKT_W: begin
            w_head_seen = 1'b1;
            w_head_seg  = w_head.seg;
          end
          AXI_PKT_R: begin
            r_head_seen = 1'b1;
            r_head_seg  = r_head.seg;
          end
          default: ;
        endcase
      end
      if (c_valid_r && c_kind_r[k] == KIND_STRB) begin
        strb_slot[strb_count[1:0]] = c_slots_r[k];
        strb_count                 = strb_count + 1'b1;
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Stage 2: beat assembly
  // ==========================================================================

  // Data slots of one kind are compacted and appended to the up to three
  // slots held from earlier chunks. A chunk completes at most one beat of
  // each kind, and a beat never completes in the chunk that holds the header
  // or strobe slots of its own segment, so the segment registers still
  // describe it.
  slot_t [CHUNK-2:0] w_hold_r;
  logic  [      1:0] w_hold_count_r;
  slot_t [CHUNK-2:0] r_hold_r;
  logic  [      1:0] r_hold_count_r;

  slot_t [CHUNK-2:0] w_hold_nxt;
  logic  [      1:0] w_hold_count_nxt;
  logic              w_beat_done;
  data_t             w_beat;
  slot_t [CHUNK-2:0] r_hold_nxt;
  logic  [      1:0] r_hold_count_nxt;
  logic              r_beat_done;
  data_t             r_beat;

  function automatic void assemble(
      input chunk_t slots, input kind_e [CHUNK-1:0] kinds, input kind_e want, input logic valid,
      input slot_t [CHUNK-2:0] hold, input logic [1:0] hold_count, output logic done,
      output data_t beat, output slot_t [CHUNK-2:0] hold_nxt, output logic [1:0] hold_count_nxt);
    slot_t [CHUNK-1:0] incoming;
    slot_t [SEQ_N-1:0] seq;
    logic  [      2:0] count;
    logic  [      2:0] total;
    incoming = '0;
    count    = '0;
    for (int k = 0; k < CHUNK; k++) begin
      if (valid && kinds[k] == want) begin
        incoming[count[1:0]] = slots[k];
        count                = count + 1'b1;
      end
    end
    for (int i = 0; i < SEQ_N; i++) begin
      if (i < int'(hold_count)) seq[i] = hold[i];
      else if (i - int'(hold_count) < CHUNK) seq[i] = incoming[i-int'(hold_count)];
      else seq[i] = '0;
    end
    total = 3'(hold_count) + count;
    done  = (total >= 3'(CHUNK));
    beat  = {seq[3], seq[2], seq[1], seq[0]};
    for (int i = 0; i < CHUNK - 1; i++) hold_nxt[i] = done ? seq[i+CHUNK] : seq[i];
    hold_count_nxt = done ? 2'(total - 3'(CHUNK)) : total[1:0];
  endfunction

  always_comb begin
    assemble(c_slots_r, c_kind_r, KIND_WDATA, c_valid_r, w_hold_r, w_hold_count_r, w_beat_done,
             w_beat, w_hold_nxt, w_hold_count_nxt);
    assemble(c_slots_r, c_kind_r, KIND_RDATA, c_valid_r, r_hold_r, r_hold_count_r, r_beat_done,
             r_beat, r_hold_nxt, r_hold_count_nxt);
  end

  // ==========================================================================
  // Stage 2: segment state
  // ==========================================================================

  // The strobe slot count is used in stage 1 only
  /* verilator lint_off UNUSEDSIGNAL */
  w_seg_t                        w_seg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  seg_idx_t                      w_beat_idx_r;
  seg_idx_t                      w_partial_idx_r;
  logic     [               2:0] w_strb_wr_r;
  slot_t    [MAX_STRB_SLOTS-1:0] strb_mem_r;
  r_seg_t                        r_seg_r;
  seg_idx_t                      r_beat_idx_r;
  strb_t                         w_strb;
  slot_t                         w_strb_pair;

  assign w_strb_pair = strb_mem_r[w_partial_idx_r[3:1]];
  assign w_strb      = !w_seg_r.partial[w_beat_idx_r] ? '1 :
                       w_partial_idx_r[0] ? w_strb_pair[SLOT_W-1:STRB_W] : w_strb_pair[STRB_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      w_hold_count_r  <= '0;
      r_hold_count_r  <= '0;
      w_seg_r         <= '0;
      w_beat_idx_r    <= '0;
      w_partial_idx_r <= '0;
      w_strb_wr_r     <= '0;
      r_seg_r         <= '0;
      r_beat_idx_r    <= '0;
    end else begin
      w_hold_count_r <= w_hold_count_nxt;
      r_hold_count_r <= r_hold_count_nxt;
      if (w_head_seen) begin
        w_seg_r         <= w_head_seg;
        w_beat_idx_r    <= '0;
        w_partial_idx_r <= '0;
        w_strb_wr_r     <= strb_count;
      end else begin
        w_strb_wr_r <= w_strb_wr_r + strb_count;
        if (w_beat_done) begin
          w_beat_idx_r <= w_beat_idx_r + 1'b1;
          if (w_seg_r.partial[w_beat_idx_r]) w_partial_idx_r <= w_partial_idx_r + 1'b1;
        end
      end
      if (r_head_seen) begin
        r_seg_r      <= r_head_seg;
        r_beat_idx_r <= '0;
      end else if (r_beat_done) begin
        r_beat_idx_r <= r_beat_idx_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    w_hold_r <= w_hold_nxt;
    r_hold_r <= r_hold_nxt;
    for (int k = 0; k < CHUNK; k++) begin
      logic [2:0] idx;
      idx = (w_head_seen ? 3'd0 : w_strb_wr_r) + 3'(k);
      if (3'(k) < strb_count) strb_mem_r[idx] <= strb_slot[k];
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_aw_count <= '0;
      o_ar_count <= '0;
      o_b_count  <= '0;
      o_w_valid  <= 1'b0;
      o_r_valid  <= 1'b0;
      o_wr_ret   <= '0;
    end else begin
      o_aw_count <= aw_count;
      o_ar_count <= ar_count;
      o_b_count  <= b_count;
      o_w_valid  <= w_beat_done;
      o_r_valid  <= r_beat_done;
      o_wr_ret   <= strb_count + 3'(w_head_seen);
    end
  end

  always_ff @(posedge i_clk) begin
    o_aw_req <= aw_req;
    o_ar_req <= ar_req;
    o_b      <= b_lane;
    if (w_beat_done) begin
      o_w_data      <= w_beat;
      o_w_side.strb <= w_strb;
      o_w_side.last <= w_seg_r.last && (w_beat_idx_r == w_seg_r.beats_m1);
    end
    if (r_beat_done) begin
      o_r_data      <= r_beat;
      o_r_side.id   <= r_seg_r.id;
      o_r_side.resp <= r_seg_r.resp[r_beat_idx_r];
      o_r_side.last <= r_seg_r.last && (r_beat_idx_r == r_seg_r.beats_m1);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_w_head :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    w_head_seen |-> !(w_beat_done && w_hold_count_r == 2'd0 && strb_count != 3'd0))
  else $error("hsd_axi_parse: beat completed beside its own strobe slots");
  a_w_head_count :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    w_head_seen |-> (w_head_seg.strb_slots <= 4'(MAX_STRB_SLOTS)))
  else $error("hsd_axi_parse: too many strobe slots");
  a_w_beats :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    w_beat_done && !w_head_seen |-> (w_beat_idx_r <= w_seg_r.beats_m1))
  else $error("hsd_axi_parse: write beat beyond its segment");
  a_r_beats :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    r_beat_done && !r_head_seen |-> (r_beat_idx_r <= r_seg_r.beats_m1))
  else $error("hsd_axi_parse: read beat beyond its segment");
`endif

endmodule
