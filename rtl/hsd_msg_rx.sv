// ============================================================================
// hsd_msg_rx.sv : message receive queues and delivery
// ============================================================================

module hsd_msg_rx
  import hsd_pkg::*;
  import hsd_msg_pkg::*;
#(
    parameter  int unsigned FAB_CRED_W = 8,
    localparam int unsigned NCLS       = NUM_MSG_CLASSES,
    localparam int unsigned DEPTH      = MSG_RXQ_DEPTH,
    localparam int unsigned PTR_W      = $clog2(DEPTH),
    localparam int unsigned CNT_W      = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_clear,

    // Unpacked stream
    input logic   i_hdr_valid,
    input slot_t  i_hdr,
    input logic   i_beat_valid,
    input chunk_t i_beat,
    input slot_t  i_beat_hdr,

    // Fabric
    output logic                o_msg_valid,
    output msg_cls_t            o_msg_class,
    output msg_t                o_msg_data,
    input  logic     [NCLS-1:0] i_msg_credit,

    // Credit returns and queue reads
    output logic [NCLS-1:0][CRED_RET_W-1:0] o_cred_ret,
    output logic [NCLS-1:0]                 o_pop
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [FAB_CRED_W-1:0] fab_t;

  // ==========================================================================
  // Queue RAM, one region per class
  // ==========================================================================

  logic                            ram_we;
  logic      [MSG_CLS_W+PTR_W-1:0] ram_waddr;
  logic                            ram_re;
  logic      [MSG_CLS_W+PTR_W-1:0] ram_raddr;
  msg_t                            ram_rdata;
  // Only the class of a beat's header is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  msg_head_t                       beat_head;
  /* verilator lint_on UNUSEDSIGNAL */
  msg_head_t                       hdr_head;

  assign beat_head = msg_head_t'(i_beat_hdr);
  assign hdr_head  = msg_head_t'(i_hdr);

  hsd_ram_1r1w #(
      .DEPTH(NCLS * DEPTH),
      .WIDTH(MSG_W)
  ) u_rxq_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(i_beat),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // Delivery
  // ==========================================================================

  ptr_t     [NCLS-1:0] wptr_r;
  ptr_t     [NCLS-1:0] rptr_r;
  cnt_t     [NCLS-1:0] count_r;
  fab_t     [NCLS-1:0] fab_r;
  msg_cls_t            rr_r;
  logic                out_valid_r;
  msg_cls_t            out_cls_r;

  logic                pick_valid;
  msg_cls_t            pick_cls;
  logic     [NCLS-1:0] push;
  logic     [NCLS-1:0] pop;

  // Round-robin pick among classes holding a message and a fabric credit
  always_comb begin
    pick_valid = 1'b0;
    pick_cls   = rr_r;
    for (int i = NCLS - 1; i >= 0; i--) begin
      msg_cls_t c;
      c = rr_r + msg_cls_t'(i);
      if ((count_r[c] != '0) && (fab_r[c] != '0)) begin
        pick_valid = 1'b1;
        pick_cls   = c;
      end
    end
  end

  always_comb begin
    push = '0;
    pop  = '0;
    if (i_beat_valid && !i_link_clear) push[beat_head.cls] = 1'b1;
    if (pick_valid && !i_link_clear) pop[pick_cls] = 1'b1;
  end

  assign ram_we    = i_beat_valid && !i_link_clear;
  assign ram_waddr = {beat_head.cls, wptr_r[beat_head.cls]};
  assign ram_re    = pick_valid && !i_link_clear;
  assign ram_raddr = {pick_cls, rptr_r[pick_cls]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r      <= '0;
      rptr_r      <= '0;
      count_r     <= '0;
      fab_r       <= '0;
      rr_r        <= '0;
      out_valid_r <= 1'b0;
      out_cls_r   <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        if (i_link_clear) begin
          wptr_r[c]  <= '0;
          rptr_r[c]  <= '0;
          count_r[c] <= '0;
        end else begin
          if (push[c]) wptr_r[c] <= wptr_r[c] + 1'b1;
          if (pop[c]) rptr_r[c] <= rptr_r[c] + 1'b1;
          count_r[c] <= count_r[c] + cnt_t'(push[c]) - cnt_t'(pop[c]);
        end
        // Fabric credits are not part of the link state
        fab_r[c] <= fab_r[c] + fab_t'(i_msg_credit[c]) - fab_t'(pop[c]);
      end
      if (pick_valid && !i_link_clear) rr_r <= pick_cls + 1'b1;
      out_valid_r <= pick_valid && !i_link_clear;
      out_cls_r   <= pick_cls;
    end
  end

  assign o_msg_valid = out_valid_r;
  assign o_msg_class = out_cls_r;
  assign o_msg_data  = ram_rdata;
  assign o_pop       = pop;

  // ==========================================================================
  // Credit returns
  // ==========================================================================

  // Headers are never stored and return their slot when parsed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      o_cred_ret <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        logic hdr_here;
        hdr_here = i_hdr_valid && (hdr_head.cls == msg_cls_t'(c));
        o_cred_ret[c] <= (pop[c] ? CRED_RET_W'(SLOTS_PER_BEAT) : '0) + CRED_RET_W'(hdr_here);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < NCLS; c++) begin : g_assert
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      push[c] |-> (count_r[c] < cnt_t'(DEPTH)) || pop[c])
    else $error("hsd_msg_rx: class %0d queue overflow, credits broken", c);
    // Judged two edges late, so that a pulse of a fabric that is already in
    // reset is excused by the unit reset that follows
    a_fab_overflow :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ##2 !$past(
        i_msg_credit[c] && (fab_r[c] == '1), 2
    ))
    else $error("hsd_msg_rx: class %0d fabric credit counter overflow", c);
  end
  a_hdr_type :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    i_hdr_valid |-> (hdr_head.head.pkt_type == PKT_MSG) && (hdr_head.reserved == '0))
  else $error("hsd_msg_rx: unknown message packet header");
  a_hdr_size :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    i_hdr_valid |-> (hdr_head.head.data_slots <= PKT_COUNT_W'(MSGS_PER_PKT * SLOTS_PER_BEAT)))
  else $error("hsd_msg_rx: message packet longer than four messages");
  a_valid_credit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ram_re |-> (fab_r[pick_cls] != '0))
  else $error("hsd_msg_rx: delivery without a fabric credit");
`endif

endmodule
