// ============================================================================
// hsd_msg_srx.sv : stream receive queue and delivery
// ============================================================================

module hsd_msg_srx
  import hsd_pkg::*;
  import hsd_msg_pkg::*;
#(
    localparam int unsigned DEPTH = ST_RXQ_DEPTH,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_clear,

    // Unpacked stream
    input logic   i_hdr_valid,
    input logic   i_beat_valid,
    input chunk_t i_beat,
    input slot_t  i_beat_hdr,
    input logic   i_beat_pkt_last,

    // Fabric
    output logic  o_tvalid,
    input  logic  i_tready,
    output msg_t  o_tdata,
    output keep_t o_tkeep,
    output logic  o_tlast,

    // Credit returns and queue reads
    output logic [CRED_RET_W-1:0] o_cred_ret,
    output logic                  o_pop
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // ==========================================================================
  // Queue RAM
  // ==========================================================================

  st_head_t beat_head;
  st_beat_t wr_beat;
  st_beat_t rd_beat;
  logic     ram_we;
  logic     ram_re;
  ptr_t     wptr_r;
  ptr_t     rptr_r;
  cnt_t     count_r;

  assign beat_head    = st_head_t'(i_beat_hdr);
  assign wr_beat.data = i_beat;
  assign wr_beat.last = i_beat_pkt_last && beat_head.last;
  assign wr_beat.keep = (i_beat_pkt_last && beat_head.partial) ? beat_head.keep : '1;
  assign ram_we       = i_beat_valid && !i_link_clear;

  hsd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(st_beat_t))
  ) u_rxq_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(wptr_r),
      .i_wdata(wr_beat),
      .i_re   (ram_re),
      .i_raddr(rptr_r),
      .o_rdata(rd_beat)
  );

  // ==========================================================================
  // Delivery
  // ==========================================================================

  // The RAM output register is the output stage: it holds its beat until the
  // next read, so a read is issued only when the presented beat is taken.
  logic out_valid_r;
  logic abort_out_r;
  logic tvalid_r;
  logic out_valid_nxt;
  logic abort_out_nxt;
  logic abort_pend_r;
  logic open_r;
  logic accept;
  logic out_free;
  logic open_nxt;

  assign o_tvalid = tvalid_r;
  // TKEEP and TLAST are driven low while idle, so they are known before the
  // first read of the RAM
  assign o_tdata  = abort_out_r ? '0 : rd_beat.data;
  assign o_tkeep  = out_valid_r ? rd_beat.keep : '0;
  assign o_tlast  = abort_out_r || (out_valid_r && rd_beat.last);

  assign accept   = o_tvalid && i_tready;
  assign out_free = !o_tvalid || accept;
  assign ram_re   = (count_r != '0) && out_free && !abort_pend_r && !i_link_clear;

  always_comb begin
    out_valid_nxt = out_valid_r;
    if (ram_re) out_valid_nxt = 1'b1;
    else if (accept) out_valid_nxt = 1'b0;

    abort_out_nxt = abort_out_r;
    if (abort_pend_r && out_free && !i_link_clear) abort_out_nxt = 1'b1;
    else if (accept) abort_out_nxt = 1'b0;
  end

  // Frame state at the fabric after this cycle's transfer
  always_comb begin
    open_nxt = open_r;
    if (accept) open_nxt = !abort_out_r && !rd_beat.last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r       <= '0;
      rptr_r       <= '0;
      count_r      <= '0;
      out_valid_r  <= 1'b0;
      abort_out_r  <= 1'b0;
      tvalid_r     <= 1'b0;
      abort_pend_r <= 1'b0;
      open_r       <= 1'b0;
    end else begin
      open_r <= open_nxt;

      if (i_link_clear) begin
        wptr_r  <= '0;
        rptr_r  <= '0;
        count_r <= '0;
      end else begin
        if (ram_we) wptr_r <= wptr_r + 1'b1;
        if (ram_re) rptr_r <= rptr_r + 1'b1;
        count_r <= count_r + cnt_t'(ram_we) - cnt_t'(ram_re);
      end

      out_valid_r <= out_valid_nxt;
      abort_out_r <= abort_out_nxt;
      tvalid_r    <= out_valid_nxt || abort_out_nxt;

      // A presented beat survives the clear; the abort follows it when the
      // frame is still open after it.
      if (i_link_clear) begin
        if (o_tvalid && !accept) abort_pend_r <= !abort_out_r && !rd_beat.last;
        else abort_pend_r <= open_nxt;
      end else if (abort_pend_r && out_free) begin
        abort_pend_r <= 1'b0;
      end
    end
  end

  assign o_pop = ram_re;

  // ==========================================================================
  // Credit returns
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      o_cred_ret <= '0;
    end else begin
      o_cred_ret <= (ram_re ? CRED_RET_W'(SLOTS_PER_BEAT) : '0) + CRED_RET_W'(i_hdr_valid);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    ram_we |-> (int'(count_r) < DEPTH) || ram_re)
  else $error("hsd_msg_srx: stream queue overflow, credits broken");
  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tkeep
  ) && $stable(
      o_tlast
  ))
  else $error("hsd_msg_srx: beat changed before TREADY");
  a_tvalid_sources :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_tvalid == (out_valid_r || abort_out_r))
  else $error("hsd_msg_srx: TVALID register out of step with its sources");
  a_one_source :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(out_valid_r && abort_out_r))
  else $error("hsd_msg_srx: abort and data presented together");
  a_hdr_type :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    i_beat_valid |-> (beat_head.head.pkt_type == PKT_STREAM) && (beat_head.reserved == '0))
  else $error("hsd_msg_srx: unknown stream packet header");
`endif

endmodule
