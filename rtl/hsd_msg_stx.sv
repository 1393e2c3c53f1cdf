// ============================================================================
// hsd_msg_stx.sv : stream ingress buffer and segment packetizer
// ============================================================================

module hsd_msg_stx
  import hsd_pkg::*;
  import hsd_msg_pkg::*;
#(
    parameter  int unsigned BUF_DEPTH  = 32,
    parameter  int unsigned SEG_DEPTH  = 8,
    localparam int unsigned PTR_W      = $clog2(BUF_DEPTH),
    localparam int unsigned CNT_W      = $clog2(BUF_DEPTH + 1),
    localparam int unsigned SEG_PTR_W  = $clog2(SEG_DEPTH),
    localparam int unsigned SEG_CNT_W  = $clog2(SEG_DEPTH + 1),
    localparam int unsigned SEG_BEAT_W = $clog2(BEATS_PER_SEG)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_active,
    input logic i_link_clear,

    // Fabric port enable
    input logic i_port_en,

    // Fabric
    input  logic  i_tvalid,
    output logic  o_tready,
    input  msg_t  i_tdata,
    input  keep_t i_tkeep,
    input  logic  i_tlast,

    // Credits
    output logic                  o_cred_req_valid,
    output logic [CRED_REQ_W-1:0] o_cred_req_slots,
    input  logic                  i_cred_gnt,

    // Egress slot queue
    output logic         o_wr_valid,
    output logic   [2:0] o_wr_count,
    output chunk_t       o_wr_slots,
    output logic   [3:0] o_wr_end,
    input  logic         i_wr_ready,

    // Beats removed by a link clear or dropped from a cut frame
    output logic [CNT_W-1:0] o_discard
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [SEG_PTR_W-1:0] seg_ptr_t;
  typedef logic [SEG_CNT_W-1:0] seg_cnt_t;
  typedef logic [SEG_BEAT_W-1:0] beats_t;

  // Closed segment; beats holds the beat count minus one
  typedef struct packed {
    ptr_t   start;
    beats_t beats;
    logic   last;
    logic   partial;
    keep_t  keep;
  } seg_t;

  // ==========================================================================
  // Beat buffer
  // ==========================================================================

  logic ram_re;
  ptr_t ram_raddr;
  msg_t ram_rdata;
  ptr_t wptr_r;
  cnt_t buf_count_r;
  logic room_r;
  logic fire;

  assign o_tready = i_port_en && room_r && i_link_active;
  assign fire     = i_tvalid && o_tready;

  hsd_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(MSG_W)
  ) u_buf_ram (
      .i_clk  (i_clk),
      .i_we   (fire),
      .i_waddr(wptr_r),
      .i_wdata(i_tdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // Segment forming
  // ==========================================================================

  // A segment closes at 16 beats, at TLAST, after a beat with partial TKEEP,
  // or in a cycle with TVALID low. Back-pressure alone does not close it,
  // because closing on it would break a stalled stream into one-beat
  // segments that the writer drains more slowly than full ones.
  logic   open_r;
  ptr_t   open_start_r;
  beats_t open_beats_r;
  logic   close;
  seg_t   close_seg;

  // The segment fields are chosen by TVALID alone, not by the transfer, to
  // keep TREADY off the late select of 600 queue bits. With TVALID high and
  // TREADY low nothing is written, so the fields do not matter then.
  always_comb begin
    close_seg = '0;
    close     = 1'b0;
    if (i_tvalid) begin
      close_seg.start   = open_r ? open_start_r : wptr_r;
      close_seg.beats   = open_r ? open_beats_r + 1'b1 : '0;
      close_seg.last    = i_tlast;
      close_seg.partial = (i_tkeep != '1);
      close_seg.keep    = i_tkeep;
      if (o_tready) begin
        close = i_tlast || (i_tkeep != '1) || (close_seg.beats == '1);
      end
    end else if (open_r) begin
      close_seg.start = open_start_r;
      close_seg.beats = open_beats_r;
      close_seg.keep  = '1;
      close           = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      open_start_r <= '0;
      open_beats_r <= '0;
      wptr_r       <= '0;
    end else begin
      if (fire) wptr_r <= wptr_r + 1'b1;
      if (close) begin
        open_r <= 1'b0;
      end else if (fire) begin
        open_r       <= 1'b1;
        open_start_r <= open_r ? open_start_r : wptr_r;
        open_beats_r <= open_r ? open_beats_r + 1'b1 : '0;
      end
    end
  end

  // ==========================================================================
  // Segment queue
  // ==========================================================================

  // Entries from rd to req are granted, from req to wr wait for credits
  seg_t     seg_r       [SEG_DEPTH];
  seg_ptr_t seg_wr_r;
  seg_ptr_t seg_req_r;
  seg_ptr_t seg_rd_r;
  seg_cnt_t seg_count_r;
  seg_cnt_t seg_gnt_r;
  cnt_t     gnt_beats_r;
  logic     req_valid_r;
  logic     on_link_r;
  logic     drop_r;

  // The request needs only the length and last flag of its segment
  /* verilator lint_off UNUSEDSIGNAL */
  seg_t     req_seg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     waiting;
  logic     grant;
  logic     drop;
  cnt_t     req_beats;

  assign req_seg   = seg_r[seg_req_r];
  assign req_beats = cnt_t'(req_seg.beats) + 1'b1;
  assign waiting   = (seg_count_r != seg_gnt_r);
  assign grant     = req_valid_r && i_cred_gnt && !i_link_clear;

  // The rest of a frame cut by a link clear is dropped up to its TLAST
  assign drop      = drop_r && waiting && !req_valid_r && !i_link_clear;

  always_ff @(posedge i_clk) begin
    if (close) seg_r[seg_wr_r] <= close_seg;
  end

  // ==========================================================================
  // Egress writer
  // ==========================================================================

  typedef enum logic {
    WR_HEAD,
    WR_DATA
  } wr_state_e;

  wr_state_e wr_state_r;
  beats_t    wr_left_r;
  ptr_t      wr_next_r;
  seg_t      rd_seg;
  st_head_t  head;
  logic      head_fire;
  logic      data_fire;
  logic      seg_done;

  assign rd_seg    = seg_r[seg_rd_r];
  assign head_fire = (wr_state_r == WR_HEAD) && (seg_gnt_r != '0) && i_wr_ready && !i_link_clear;
  assign data_fire = (wr_state_r == WR_DATA) && i_wr_ready && !i_link_clear;
  assign seg_done  = data_fire && (wr_left_r == '0);

  always_comb begin
    head                 = '0;
    head.head.pkt_type   = PKT_STREAM;
    head.head.data_slots = (PKT_COUNT_W'(rd_seg.beats) + 1'b1) << 2;
    head.last            = rd_seg.last;
    head.partial         = rd_seg.partial;
    head.keep            = rd_seg.partial ? rd_seg.keep : '0;
  end

  assign ram_re    = head_fire || (data_fire && (wr_left_r != '0));
  assign ram_raddr = head_fire ? rd_seg.start : wr_next_r;

  always_comb begin
    o_wr_valid = 1'b0;
    o_wr_count = 3'd4;
    o_wr_slots = ram_rdata;
    o_wr_end   = 4'b0000;
    if (wr_state_r == WR_HEAD) begin
      o_wr_valid    = (seg_gnt_r != '0) && !i_link_clear;
      o_wr_count    = 3'd1;
      o_wr_slots    = '0;
      o_wr_slots[0] = slot_t'(head);
    end else begin
      o_wr_valid  = !i_link_clear;
      o_wr_end[3] = (wr_left_r == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      wr_state_r <= WR_HEAD;
      wr_left_r  <= '0;
      wr_next_r  <= '0;
    end else if (head_fire) begin
      wr_state_r <= WR_DATA;
      wr_left_r  <= rd_seg.beats;
      wr_next_r  <= rd_seg.start + 1'b1;
    end else if (data_fire) begin
      wr_left_r <= wr_left_r - 1'b1;
      wr_next_r <= wr_next_r + 1'b1;
      if (wr_left_r == '0) wr_state_r <= WR_HEAD;
    end
  end

  // ==========================================================================
  // Queue pointers, credits and occupancy
  // ==========================================================================

  cnt_t     buf_count_nxt;
  seg_cnt_t seg_count_nxt;
  cnt_t     freed;
  cnt_t     discard_nxt;

  always_comb begin
    freed       = cnt_t'(data_fire);
    discard_nxt = '0;
    if (i_link_clear) begin
      freed       = gnt_beats_r;
      discard_nxt = gnt_beats_r;
    end else if (drop) begin
      freed       = req_beats;
      discard_nxt = req_beats;
    end
    buf_count_nxt = buf_count_r + cnt_t'(fire) - freed;
    seg_count_nxt = seg_count_r + seg_cnt_t'(close)
                    - (i_link_clear ? seg_gnt_r : seg_cnt_t'(seg_done || drop));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_wr_r    <= '0;
      seg_req_r   <= '0;
      seg_rd_r    <= '0;
      seg_count_r <= '0;
      seg_gnt_r   <= '0;
      gnt_beats_r <= '0;
      buf_count_r <= '0;
      req_valid_r <= 1'b0;
      on_link_r   <= 1'b0;
      drop_r      <= 1'b0;
      room_r      <= 1'b0;
      o_discard   <= '0;
    end else begin
      if (close) seg_wr_r <= seg_wr_r + 1'b1;
      seg_count_r <= seg_count_nxt;
      buf_count_r <= buf_count_nxt;
      o_discard   <= discard_nxt;

      if (i_link_clear) begin
        seg_rd_r    <= seg_req_r;
        seg_gnt_r   <= '0;
        gnt_beats_r <= '0;
        on_link_r   <= 1'b0;
        drop_r      <= drop_r || on_link_r;
        // A request for the rest of a cut frame is withdrawn with the clear
        if (on_link_r) req_valid_r <= 1'b0;
      end else begin
        if (seg_done) seg_rd_r <= seg_rd_r + 1'b1;
        if (grant || drop) seg_req_r <= seg_req_r + 1'b1;
        if (drop) seg_rd_r <= seg_rd_r + 1'b1;
        if (drop && req_seg.last) drop_r <= 1'b0;
        seg_gnt_r   <= seg_gnt_r + seg_cnt_t'(grant) - seg_cnt_t'(seg_done);
        gnt_beats_r <= gnt_beats_r + (grant ? req_beats : '0) - cnt_t'(data_fire);
        if (grant) on_link_r <= !req_seg.last;

        if (grant) req_valid_r <= 1'b0;
        else if (waiting && !drop_r) req_valid_r <= 1'b1;
      end

      // Room for a beat, and for the segment it may close
      room_r <= (buf_count_nxt < cnt_t'(BUF_DEPTH))
                && (32'(seg_count_nxt) + 32'(open_r && !close || fire && !close) < SEG_DEPTH);
    end
  end

  assign o_cred_req_valid = req_valid_r;
  // Zero while idle, so the count is known from reset on
  assign o_cred_req_slots = req_valid_r ? CRED_REQ_W'(1 + (int'(req_beats) << 2)) : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_buf_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(buf_count_r) <= BUF_DEPTH)
  else $error("hsd_msg_stx: beat buffer overflow");
  a_seg_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    int'(seg_count_r) <= SEG_DEPTH && seg_gnt_r <= seg_count_r)
  else $error("hsd_msg_stx: segment queue overflow");
  // The hold is judged two edges late, so that a source which drops TVALID
  // with the reset input is excused by the reset, which reaches this unit two
  // edges after the input.
  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    (i_tvalid && !o_tready) ##3 1'b1 |-> $past(
      i_tvalid, 2
  ))
  else $error("hsd_msg_stx: TVALID dropped before TREADY");
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_rst_n && !i_link_clear && req_valid_r && !i_cred_gnt |=> req_valid_r && $stable(
      o_cred_req_slots
  ))
  else $error("hsd_msg_stx: credit request changed before its grant");
  a_req_waiting :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) req_valid_r |-> waiting)
  else $error("hsd_msg_stx: credit request without a segment");
  a_gnt_beats :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) gnt_beats_r <= buf_count_r)
  else $error("hsd_msg_stx: granted beats exceed the buffer");
`endif

endmodule
