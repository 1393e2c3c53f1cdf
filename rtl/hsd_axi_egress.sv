// ============================================================================
// hsd_axi_egress.sv : AXI packetizer, credit requests and egress queue
// ============================================================================

module hsd_axi_egress
  import hsd_pkg::*;
  import hsd_axi_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_clear,

    // AW and AR requests
    input  logic     i_aw_valid,
    input  axi_req_t i_aw_req,
    output logic     o_aw_pop,
    input  logic     i_ar_valid,
    input  axi_req_t i_ar_req,
    output logic     o_ar_pop,

    // W segments
    input  logic   i_wseg_valid,
    input  w_seg_t i_wseg,
    output logic   o_wseg_pop,
    input  slot_t  i_wstrb_slot,
    output logic   o_wstrb_pop,
    input  logic   i_wbeat_valid,
    input  data_t  i_wbeat,
    output logic   o_wbeat_pop,

    // R segments and B responses
    input  logic   i_rseg_valid,
    input  r_seg_t i_rseg,
    output logic   o_rseg_pop,
    input  logic   i_rbeat_valid,
    input  data_t  i_rbeat,
    output logic   o_rbeat_pop,
    input  logic   i_b_valid,
    input  axi_b_t i_b,
    output logic   o_b_pop,

    // Credits
    output logic [1:0]                 o_cred_req_valid,
    output logic [1:0][CRED_REQ_W-1:0] o_cred_req_slots,
    input  logic [1:0]                 i_cred_gnt,

    // Chunk side
    output logic         o_egr_valid,
    output logic         o_egr_more,
    output logic   [2:0] o_egr_count,
    output chunk_t       o_egr_slots,
    input  logic         i_egr_take,
    input  logic         i_egr_short
);

  localparam int unsigned WR = CLS_AXI_WR;
  localparam int unsigned RD = CLS_AXI_RD;

  typedef enum logic [1:0] {
    PH_IDLE = 2'd0,
    PH_STRB = 2'd1,
    PH_DATA = 2'd2
  } phase_e;

  function automatic logic [CRED_REQ_W-1:0] w_seg_slots(input logic [3:0] strb_slots,
                                                        input seg_idx_t beats_m1);
    return CRED_REQ_W'(1) + CRED_REQ_W'(strb_slots) + CRED_REQ_W'({beats_m1, 2'b00})
           + CRED_REQ_W'(SLOTS_PER_BEAT);
  endfunction

  // ==========================================================================
  // Credit requests
  // ==========================================================================

  // A packet leaves its source queue when its credits are requested, which
  // commits it, and waits in a short granted queue for the writer. Write-class
  // packets are requested and written in one order, so an AW packet always
  // precedes the W segments of its burst.
  typedef struct packed {
    logic     is_w;
    w_seg_t   seg;
    axi_req_t req;
  } granted_t;

  localparam int unsigned GQ_DEPTH = 4;
  localparam int unsigned GQ_CNT_W = $clog2(GQ_DEPTH + 1);

  logic                      wr_req_r;
  logic     [CRED_REQ_W-1:0] wr_req_slots_r;
  granted_t                  wr_req_pkt_r;
  logic     [           7:0] aw_ahead_r;
  logic                      rd_req_r;
  axi_req_t                  rd_req_pkt_r;
  logic                      wr_gq_full;
  logic                      wr_gq_empty;
  logic     [  GQ_CNT_W-1:0] wr_gq_count;
  logic     [  GQ_CNT_W-1:0] rd_gq_count;
  granted_t                  wr_gq_head;
  logic                      wr_gq_pop;
  logic                      rd_gq_full;
  logic                      rd_gq_empty;
  axi_req_t                  rd_gq_head;
  logic                      rd_gq_pop;
  logic                      wr_select;
  logic                      rd_select;

  // A new request may follow its predecessor's grant in the same cycle
  assign wr_select  = (!wr_req_r || i_cred_gnt[WR])
                      && ((wr_gq_count + GQ_CNT_W'(wr_req_r)) < GQ_CNT_W'(GQ_DEPTH));
  // Closed W segments go first, as their data holds the segment buffer
  assign o_wseg_pop = wr_select && i_wseg_valid && (aw_ahead_r != '0);
  assign o_aw_pop = wr_select && i_aw_valid && !o_wseg_pop;
  assign rd_select  = (!rd_req_r || i_cred_gnt[RD])
                      && ((rd_gq_count + GQ_CNT_W'(rd_req_r)) < GQ_CNT_W'(GQ_DEPTH));
  assign o_ar_pop = rd_select && i_ar_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      wr_req_r   <= 1'b0;
      aw_ahead_r <= '0;
      rd_req_r   <= 1'b0;
    end else begin
      if (o_aw_pop || o_wseg_pop) wr_req_r <= 1'b1;
      else if (i_cred_gnt[WR]) wr_req_r <= 1'b0;
      if (o_aw_pop) aw_ahead_r <= aw_ahead_r + 1'b1;
      else if (o_wseg_pop && i_wseg.last) aw_ahead_r <= aw_ahead_r - 1'b1;
      if (o_ar_pop) rd_req_r <= 1'b1;
      else if (i_cred_gnt[RD]) rd_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_wseg_pop) begin
      wr_req_pkt_r.is_w <= 1'b1;
      wr_req_pkt_r.req  <= '0;
      wr_req_pkt_r.seg  <= i_wseg;
      wr_req_slots_r    <= w_seg_slots(i_wseg.strb_slots, i_wseg.beats_m1);
    end else if (o_aw_pop) begin
      wr_req_pkt_r.is_w <= 1'b0;
      wr_req_pkt_r.req  <= i_aw_req;
      wr_req_pkt_r.seg  <= '0;
      wr_req_slots_r    <= CRED_REQ_W'(1);
    end
    if (o_ar_pop) rd_req_pkt_r <= i_ar_req;
  end

  hsd_fifo #(
      .DEPTH(GQ_DEPTH),
      .WIDTH($bits(granted_t))
  ) u_wr_granted (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_link_clear),
      .i_push (wr_req_r && i_cred_gnt[WR] && !i_link_clear),
      .i_data (wr_req_pkt_r),
      .o_full (wr_gq_full),
      .i_pop  (wr_gq_pop),
      .o_data (wr_gq_head),
      .o_empty(wr_gq_empty),
      .o_count(wr_gq_count)
  );

  hsd_fifo #(
      .DEPTH(GQ_DEPTH),
      .WIDTH($bits(axi_req_t))
  ) u_rd_granted (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_link_clear),
      .i_push (rd_req_r && i_cred_gnt[RD] && !i_link_clear),
      .i_data (rd_req_pkt_r),
      .o_full (rd_gq_full),
      .i_pop  (rd_gq_pop),
      .o_data (rd_gq_head),
      .o_empty(rd_gq_empty),
      .o_count(rd_gq_count)
  );

  always_comb begin
    o_cred_req_valid     = '0;
    o_cred_req_slots     = '0;
    o_cred_req_valid[WR] = wr_req_r;
    o_cred_req_slots[WR] = wr_req_slots_r;
    o_cred_req_valid[RD] = rd_req_r;
    o_cred_req_slots[RD] = CRED_REQ_W'(1);
  end

  // ==========================================================================
  // Packet generator
  // ==========================================================================

  // Packets are generated whole. A segment header goes out with its first
  // strobe slot, or with its first beat when there are no strobe slots and
  // the beat is at hand, followed by one strobe slot or one beat per cycle.
  // The packer below joins the slots into full chunks.
  localparam int unsigned GEN_MAX = SLOTS_PER_CHUNK + 1;

  typedef slot_t [GEN_MAX-1:0] gen_slots_t;

  phase_e                   phase_r;
  logic                     busy_r_seg_r;
  logic       [        3:0] strb_left_r;
  logic       [        4:0] beats_left_r;
  logic                     singles_turn_r;
  logic                     seg_turn_r;
  logic                     q_ready;
  logic                     advance;
  logic                     aw_ready;
  logic                     ar_ready;
  logic                     b_ready;
  logic                     wseg_ready;
  logic                     rseg_ready;
  logic                     singles;
  logic                     take_singles;
  logic                     take_w;
  logic                     take_r;
  logic       [        2:0] gen_count;
  gen_slots_t               gen_slots;
  logic       [GEN_MAX-1:0] gen_end;
  logic                     fuse_ok;
  logic                     fuse_w;
  logic                     fuse_r;
  logic                     beat_valid;
  data_t                    beat;
  logic                     out_valid_r;
  logic       [        2:0] carry_count_r;

  assign advance = !out_valid_r || q_ready;
  assign fuse_ok = (carry_count_r < 3'(SLOTS_PER_CHUNK));

  // Single-slot packets of every ready source leave together in one cycle.
  // Turns alternate between them and a segment, and between W and R segments.
  assign aw_ready = !wr_gq_empty && !wr_gq_head.is_w;
  assign ar_ready = !rd_gq_empty;
  assign b_ready = i_b_valid;
  assign wseg_ready = !wr_gq_empty && wr_gq_head.is_w;
  assign rseg_ready = i_rseg_valid;
  assign singles = aw_ready || ar_ready || b_ready;
  assign take_singles = singles && (singles_turn_r || !(wseg_ready || rseg_ready));
  assign take_r = !take_singles && rseg_ready && (seg_turn_r || !wseg_ready);
  assign take_w = !take_singles && wseg_ready && !take_r;

  assign fuse_w = fuse_ok && wr_gq_head.is_w && (wr_gq_head.seg.strb_slots == '0) && i_wbeat_valid;
  assign fuse_r = fuse_ok && i_rbeat_valid;

  assign beat_valid = busy_r_seg_r ? i_rbeat_valid : i_wbeat_valid;
  assign beat = busy_r_seg_r ? i_rbeat : i_wbeat;

  function automatic gen_slots_t head_and_beat(input slot_t head, input data_t data);
    gen_slots_t slots;
    slots[0] = head;
    for (int k = 0; k < SLOTS_PER_BEAT; k++) slots[k+1] = data[k*SLOT_W+:SLOT_W];
    return slots;
  endfunction

  always_comb begin
    req_head_t req_head;
    w_head_t   w_head;
    r_head_t   r_head;
    b_head_t   b_head;
    gen_count = 3'd0;
    gen_slots = '0;
    gen_end = '0;
    wr_gq_pop = 1'b0;
    rd_gq_pop = 1'b0;
    o_wstrb_pop = 1'b0;
    o_wbeat_pop = 1'b0;
    o_rseg_pop = 1'b0;
    o_rbeat_pop = 1'b0;
    o_b_pop = 1'b0;
    req_head = '0;
    w_head = '0;
    r_head = '0;
    b_head = '0;
    w_head.head.pkt_type = AXI_PKT_W;
    w_head.head.data_slots =
        PKT_COUNT_W'(w_seg_slots(wr_gq_head.seg.strb_slots, wr_gq_head.seg.beats_m1) - 1'b1);
    w_head.seg = wr_gq_head.seg;
    r_head.head.pkt_type = AXI_PKT_R;
    r_head.head.data_slots = PKT_COUNT_W'({i_rseg.beats_m1, 2'b00}) + PKT_COUNT_W'(SLOTS_PER_BEAT);
    r_head.seg = i_rseg;
    case (phase_r)
      PH_IDLE: begin
        if (advance && take_singles) begin
          if (b_ready) begin
            b_head.head.pkt_type = AXI_PKT_B;
            b_head.b             = i_b;
            gen_slots[gen_count] = b_head;
            gen_end[gen_count]   = 1'b1;
            gen_count            = gen_count + 1'b1;
            o_b_pop              = 1'b1;
          end
          if (ar_ready) begin
            req_head.head.pkt_type = AXI_PKT_AR;
            req_head.req           = rd_gq_head;
            gen_slots[gen_count]   = req_head;
            gen_end[gen_count]     = 1'b1;
            gen_count              = gen_count + 1'b1;
            rd_gq_pop              = 1'b1;
          end
          if (aw_ready) begin
            req_head.head.pkt_type = AXI_PKT_AW;
            req_head.req           = wr_gq_head.req;
            gen_slots[gen_count]   = req_head;
            gen_end[gen_count]     = 1'b1;
            gen_count              = gen_count + 1'b1;
            wr_gq_pop              = 1'b1;
          end
        end else if (advance && take_w) begin
          wr_gq_pop = 1'b1;
          if (fuse_w) begin
            gen_count   = 3'(GEN_MAX);
            gen_slots   = head_and_beat(w_head, i_wbeat);
            gen_end[4]  = (wr_gq_head.seg.beats_m1 == '0);
            o_wbeat_pop = 1'b1;
          end else if (wr_gq_head.seg.strb_slots != '0) begin
            gen_count    = 3'd2;
            gen_slots[0] = w_head;
            gen_slots[1] = i_wstrb_slot;
            o_wstrb_pop  = 1'b1;
          end else begin
            gen_count    = 3'd1;
            gen_slots[0] = w_head;
          end
        end else if (advance && take_r) begin
          o_rseg_pop = 1'b1;
          if (fuse_r) begin
            gen_count   = 3'(GEN_MAX);
            gen_slots   = head_and_beat(r_head, i_rbeat);
            gen_end[4]  = (i_rseg.beats_m1 == '0);
            o_rbeat_pop = 1'b1;
          end else begin
            gen_count    = 3'd1;
            gen_slots[0] = r_head;
          end
        end
      end
      PH_STRB: begin
        if (advance) begin
          gen_count    = 3'd1;
          gen_slots[0] = i_wstrb_slot;
          o_wstrb_pop  = 1'b1;
        end
      end
      default: begin
        if (advance && beat_valid) begin
          gen_count = 3'(SLOTS_PER_BEAT);
          for (int k = 0; k < SLOTS_PER_BEAT; k++) gen_slots[k] = beat[k*SLOT_W+:SLOT_W];
          gen_end[3]  = (beats_left_r == 5'd1);
          o_wbeat_pop = !busy_r_seg_r;
          o_rbeat_pop = busy_r_seg_r;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      phase_r        <= PH_IDLE;
      busy_r_seg_r   <= 1'b0;
      strb_left_r    <= '0;
      beats_left_r   <= '0;
      singles_turn_r <= 1'b0;
      seg_turn_r     <= 1'b0;
    end else begin
      case (phase_r)
        PH_IDLE: begin
          if (advance && take_singles) begin
            singles_turn_r <= 1'b0;
          end else if (advance && take_w) begin
            singles_turn_r <= 1'b1;
            seg_turn_r     <= 1'b1;
            busy_r_seg_r   <= 1'b0;
            strb_left_r    <= wr_gq_head.seg.strb_slots - 1'b1;
            beats_left_r   <= 5'(wr_gq_head.seg.beats_m1) + 5'(!fuse_w);
            if (wr_gq_head.seg.strb_slots > 4'd1) phase_r <= PH_STRB;
            else if (!fuse_w || wr_gq_head.seg.beats_m1 != '0) phase_r <= PH_DATA;
          end else if (advance && take_r) begin
            singles_turn_r <= 1'b1;
            seg_turn_r     <= 1'b0;
            busy_r_seg_r   <= 1'b1;
            beats_left_r   <= 5'(i_rseg.beats_m1) + 5'(!fuse_r);
            if (!fuse_r || i_rseg.beats_m1 != '0) phase_r <= PH_DATA;
          end
        end
        PH_STRB: begin
          if (gen_count != 3'd0) begin
            strb_left_r <= strb_left_r - 1'b1;
            if (strb_left_r == 4'd1) phase_r <= PH_DATA;
          end
        end
        default: begin
          if (gen_count != 3'd0) begin
            beats_left_r <= beats_left_r - 1'b1;
            if (beats_left_r == 5'd1) phase_r <= PH_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Packer
  // ==========================================================================

  // Generated slots are appended to up to four carried slots, and four are
  // written whenever four are at hand. A shorter write is made only when
  // nothing was generated, and it takes every carried slot, so chunks leave
  // full while packets keep coming and a packet tail never waits longer than
  // one idle cycle. Five slots are generated only with at most three carried,
  // so the carry never overflows.
  localparam int unsigned CARRY_N = SLOTS_PER_CHUNK;
  localparam int unsigned SEQ_N = CARRY_N + GEN_MAX;

  slot_t  [CARRY_N-1:0] carry_r;
  logic   [CARRY_N-1:0] carry_end_r;
  logic   [        2:0] out_count_r;
  chunk_t               out_slots_r;
  logic   [        3:0] out_end_r;

  slot_t  [  SEQ_N-1:0] seq_slot;
  logic   [  SEQ_N-1:0] seq_end;
  logic   [        3:0] total;
  logic   [        2:0] put_count;

  always_comb begin
    for (int i = 0; i < SEQ_N; i++) begin
      int g;
      g = i - int'(carry_count_r);
      if (i < int'(carry_count_r)) begin
        seq_slot[i] = carry_r[i];
        seq_end[i]  = carry_end_r[i];
      end else if (g < GEN_MAX) begin
        seq_slot[i] = gen_slots[g];
        seq_end[i]  = gen_end[g];
      end else begin
        seq_slot[i] = NOP_SLOT;
        seq_end[i]  = 1'b0;
      end
    end
    total = 4'(carry_count_r) + 4'(gen_count);
    if (total >= 4'(SLOTS_PER_CHUNK)) put_count = 3'(SLOTS_PER_CHUNK);
    else if (gen_count == 3'd0) put_count = total[2:0];
    else put_count = 3'd0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      carry_count_r <= '0;
      carry_end_r   <= '0;
      out_valid_r   <= 1'b0;
      out_count_r   <= 3'd1;
      out_end_r     <= '0;
    end else if (advance) begin
      carry_count_r <= 3'(total - 4'(put_count));
      for (int i = 0; i < CARRY_N; i++) begin
        carry_end_r[i] <= (put_count == 3'd0) ? seq_end[i] : seq_end[SLOTS_PER_CHUNK+i];
      end
      out_valid_r <= (put_count != 3'd0);
      if (put_count != 3'd0) begin
        out_count_r <= put_count;
        for (int k = 0; k < SLOTS_PER_CHUNK; k++) begin
          out_end_r[k] <= seq_end[k] && (3'(k) < put_count);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int i = 0; i < CARRY_N; i++) begin
        carry_r[i] <= (put_count == 3'd0) ? seq_slot[i] : seq_slot[SLOTS_PER_CHUNK+i];
      end
      if (put_count != 3'd0) begin
        for (int k = 0; k < SLOTS_PER_CHUNK; k++) out_slots_r[k] <= seq_slot[k];
      end
    end
  end

  // ==========================================================================
  // Egress slot queue
  // ==========================================================================

  hsd_slot_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_link_clear),
      .i_wr_valid   (out_valid_r),
      .i_wr_count   (out_count_r),
      .i_wr_slots   (out_slots_r),
      .i_wr_end     (out_end_r),
      .o_wr_ready   (q_ready),
      .o_chunk_valid(o_egr_valid),
      .o_chunk_more (o_egr_more),
      .o_chunk_count(o_egr_count),
      .o_chunk_slots(o_egr_slots),
      .i_chunk_take (i_egr_take),
      .i_chunk_short(i_egr_short)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_wr_gq_room :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    wr_req_r && i_cred_gnt[WR] |-> !wr_gq_full)
  else $error("hsd_axi_egress: write grant with no room to keep it");
  a_rd_gq_room :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    rd_req_r && i_cred_gnt[RD] |-> !rd_gq_full)
  else $error("hsd_axi_egress: read grant with no room to keep it");
  a_carry_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    advance |-> (total - 4'(put_count)) <= 4'(CARRY_N))
  else $error("hsd_axi_egress: packer carry overrun");
  a_wr_req_hold :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    wr_req_r && !i_cred_gnt[WR] |=> wr_req_r && $stable(
      wr_req_slots_r
  ))
  else $error("hsd_axi_egress: write credit request dropped");
  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_cred_gnt[WR] |-> wr_req_r)
  else $error("hsd_axi_egress: write grant without a request");
  a_rd_gnt_requested :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_cred_gnt[RD] |-> rd_req_r)
  else $error("hsd_axi_egress: read grant without a request");
  a_beat_present :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_wbeat_pop |-> i_wbeat_valid)
  else $error("hsd_axi_egress: beat popped while absent");
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    o_wseg_pop |-> aw_ahead_r != '0)
  else $error("hsd_axi_egress: W segment requested before its AW");
`endif

endmodule
