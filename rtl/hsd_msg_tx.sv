// ============================================================================
// hsd_msg_tx.sv : message ingress queues and packetizer
// ============================================================================

module hsd_msg_tx
  import hsd_pkg::*;
  import hsd_msg_pkg::*;
#(
    parameter int unsigned IQ_DEPTH = 8,
    localparam int unsigned NCLS    = NUM_MSG_CLASSES,
    localparam int unsigned PTR_W   = $clog2(IQ_DEPTH),
    localparam int unsigned CNT_W   = $clog2(IQ_DEPTH + 1),
    localparam int unsigned ADDR_W  = $clog2(NCLS * IQ_DEPTH),
    localparam int unsigned GQ_DEPTH = 4,
    localparam int unsigned MAX_WAIT = 15,
    localparam int unsigned WAIT_W = 4,
    localparam int unsigned DISC_W  = $clog2(IQ_DEPTH + 2)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_active,
    input logic i_link_clear,

    // Fabric
    input  logic                i_msg_valid,
    input  msg_cls_t            i_msg_class,
    input  msg_t                i_msg_data,
    output logic     [NCLS-1:0] o_msg_credit,

    // Credits
    output logic [NCLS-1:0]                 o_cred_req_valid,
    output logic [NCLS-1:0][CRED_REQ_W-1:0] o_cred_req_slots,
    input  logic [NCLS-1:0]                 i_cred_gnt,

    // Egress slot queue
    output logic         o_wr_valid,
    output logic   [2:0] o_wr_count,
    output chunk_t       o_wr_slots,
    output logic   [3:0] o_wr_end,
    input  logic         i_wr_ready,

    // Fabric port enable
    input logic i_port_en,

    // Messages of credited packets removed by a link clear, and messages
    // sent without a credit
    output logic [NCLS-1:0][DISC_W-1:0] o_discard
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [2:0] num_t;

  // ==========================================================================
  // Ingress queue RAM, one region per class
  // ==========================================================================

  logic              ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic              ram_re;
  logic [ADDR_W-1:0] ram_raddr;
  msg_t              ram_rdata;

  hsd_ram_1r1w #(
      .DEPTH(NCLS * IQ_DEPTH),
      .WIDTH(MSG_W)
  ) u_iq_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(i_msg_data),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // Per-class state
  // ==========================================================================

  ptr_t [NCLS-1:0]               wptr_r;
  ptr_t [NCLS-1:0]               rptr_r;
  cnt_t [NCLS-1:0]               count_r;
  cnt_t [NCLS-1:0]               owed_r;
  cnt_t [NCLS-1:0]               granted_r;
  logic [NCLS-1:0]               req_valid_r;
  num_t [NCLS-1:0]               req_num_r;
  num_t [NCLS-1:0][GQ_DEPTH-1:0] gq_num_r;
  logic [NCLS-1:0][         1:0] gq_rd_r;
  logic [NCLS-1:0][         1:0] gq_wr_r;
  logic [NCLS-1:0][         2:0] gq_count_r;
  logic [NCLS-1:0]               credit;
  logic [NCLS-1:0][  WAIT_W-1:0] wait_r;

  logic [NCLS-1:0]               held;
  logic                          accept;
  logic                          drop;
  logic [NCLS-1:0]               push;
  logic [NCLS-1:0]               grant;
  logic [NCLS-1:0]               gq_pop;
  logic [NCLS-1:0]               freed;
  logic [NCLS-1:0]               req_start;
  num_t [NCLS-1:0]               req_num_nxt;
  cnt_t [NCLS-1:0]               unpacked;

  // The fabric holds every credit that is neither owed nor used by a queued
  // message, and may use a credit in the cycle of its pulse. A message of a
  // class without a credit is dropped, so a fabric that sends early cannot
  // overrun its queue.
  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      held[c] = credit[c] || ((int'(owed_r[c]) + int'(count_r[c])) < IQ_DEPTH);
    end
  end

  assign accept    = i_msg_valid && held[i_msg_class];
  assign drop      = i_msg_valid && !held[i_msg_class];
  assign ram_we    = accept;
  assign ram_waddr = {i_msg_class, wptr_r[i_msg_class]};

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      push[c] = accept && (i_msg_class == msg_cls_t'(c));
      grant[c] = req_valid_r[c] && i_cred_gnt[c] && !i_link_clear;
      unpacked[c] = count_r[c] - granted_r[c] - (req_valid_r[c] ? cnt_t'(req_num_r[c]) : '0);

      // A packet closes at four messages, in a cycle without any message, or
      // after MAX_WAIT cycles. Interleaved classes still fill their packets
      // under load, and the wait limit bounds the delay of a sparse class.
      req_start[c] = !req_valid_r[c] && (unpacked[c] != '0) && (gq_count_r[c] < 3'(GQ_DEPTH))
                     && ((unpacked[c] >= cnt_t'(MSGS_PER_PKT)) || !accept
                         || (wait_r[c] == WAIT_W'(MAX_WAIT)));
      req_num_nxt[c] = (unpacked[c] >= cnt_t'(MSGS_PER_PKT)) ? num_t'(MSGS_PER_PKT)
                                                              : num_t'(unpacked[c]);
    end
  end

  // ==========================================================================
  // Egress writer
  // ==========================================================================

  typedef enum logic {
    WR_HEAD,
    WR_DATA
  } wr_state_e;

  wr_state_e wr_state_r;
  msg_cls_t  wr_cls_r;
  num_t      wr_left_r;
  ptr_t      wr_next_r;
  msg_cls_t  rr_r;

  logic      pick_valid;
  msg_cls_t  pick_cls;
  logic      head_fire;
  logic      data_fire;
  msg_head_t head;

  // Round-robin pick among classes with a granted packet
  always_comb begin
    pick_valid = 1'b0;
    pick_cls   = rr_r;
    for (int i = NCLS - 1; i >= 0; i--) begin
      msg_cls_t c;
      c = rr_r + msg_cls_t'(i);
      if (gq_count_r[c] != 3'd0) begin
        pick_valid = 1'b1;
        pick_cls   = c;
      end
    end
  end

  assign head_fire = (wr_state_r == WR_HEAD) && pick_valid && i_wr_ready && !i_link_clear;
  assign data_fire = (wr_state_r == WR_DATA) && i_wr_ready && !i_link_clear;

  always_comb begin
    head                 = '0;
    head.head.pkt_type   = PKT_MSG;
    head.head.data_slots = PKT_COUNT_W'(gq_num_r[pick_cls][gq_rd_r[pick_cls]]) << 2;
    head.cls             = pick_cls;
  end

  always_comb begin
    gq_pop = '0;
    freed  = '0;
    if (head_fire) gq_pop[pick_cls] = 1'b1;
    if (data_fire) freed[wr_cls_r] = 1'b1;
  end

  assign ram_re    = head_fire || (data_fire && (wr_left_r != 3'd1));
  assign ram_raddr = head_fire ? {pick_cls, rptr_r[pick_cls]} : {wr_cls_r, wr_next_r};

  always_comb begin
    o_wr_valid = 1'b0;
    o_wr_count = 3'd0;
    o_wr_slots = ram_rdata;
    o_wr_end   = 4'b0000;
    if (wr_state_r == WR_HEAD) begin
      o_wr_valid    = pick_valid && !i_link_clear;
      o_wr_count    = 3'd1;
      o_wr_slots    = '0;
      o_wr_slots[0] = slot_t'(head);
    end else begin
      o_wr_valid  = !i_link_clear;
      o_wr_count  = 3'd4;
      o_wr_end[3] = (wr_left_r == 3'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      wr_state_r <= WR_HEAD;
      wr_cls_r   <= '0;
      wr_left_r  <= '0;
      wr_next_r  <= '0;
    end else if (head_fire) begin
      wr_state_r <= WR_DATA;
      wr_cls_r   <= pick_cls;
      wr_left_r  <= gq_num_r[pick_cls][gq_rd_r[pick_cls]];
      wr_next_r  <= rptr_r[pick_cls] + 1'b1;
    end else if (data_fire) begin
      wr_left_r <= wr_left_r - 1'b1;
      wr_next_r <= wr_next_r + 1'b1;
      if (wr_left_r == 3'd1) wr_state_r <= WR_HEAD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rr_r <= '0;
    else if (head_fire) rr_r <= pick_cls + 1'b1;
  end

  // ==========================================================================
  // Class counters
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_discard <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        o_discard[c] <= (i_link_clear ? DISC_W'(granted_r[c]) : '0)
                        + DISC_W'(drop && (i_msg_class == msg_cls_t'(c)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r      <= '0;
      rptr_r      <= '0;
      count_r     <= '0;
      granted_r   <= '0;
      req_valid_r <= '0;
      req_num_r   <= '0;
      gq_rd_r     <= '0;
      gq_wr_r     <= '0;
      gq_count_r  <= '0;
      wait_r      <= '0;
      for (int c = 0; c < NCLS; c++) owed_r[c] <= cnt_t'(IQ_DEPTH);
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        cnt_t freed_num;

        if (push[c]) wptr_r[c] <= wptr_r[c] + 1'b1;

        // Granted packets are dropped by a clear and their entries freed
        if (i_link_clear) begin
          freed_num = granted_r[c];
          rptr_r[c]     <= rptr_r[c] + ptr_t'(granted_r[c]);
          granted_r[c]  <= '0;
          gq_rd_r[c]    <= '0;
          gq_wr_r[c]    <= '0;
          gq_count_r[c] <= '0;
        end else begin
          freed_num = cnt_t'(freed[c]);
          if (freed[c]) rptr_r[c] <= rptr_r[c] + 1'b1;
          granted_r[c] <= granted_r[c] + (grant[c] ? cnt_t'(req_num_r[c]) : '0) - cnt_t'(freed[c]);
          if (grant[c]) begin
            gq_num_r[c][gq_wr_r[c]] <= req_num_r[c];
            gq_wr_r[c]              <= gq_wr_r[c] + 1'b1;
          end
          if (gq_pop[c]) gq_rd_r[c] <= gq_rd_r[c] + 1'b1;
          gq_count_r[c] <= gq_count_r[c] + 3'(grant[c]) - 3'(gq_pop[c]);
        end

        count_r[c] <= count_r[c] + cnt_t'(push[c]) - freed_num;

        // Age of the oldest message not yet in a packet
        if (req_start[c] || (unpacked[c] == '0)) wait_r[c] <= '0;
        else if (wait_r[c] != WAIT_W'(MAX_WAIT)) wait_r[c] <= wait_r[c] + 1'b1;

        // Credit request, withdrawn by nothing but a reset
        if (grant[c]) begin
          req_valid_r[c] <= 1'b0;
        end else if (req_start[c] && !i_link_clear) begin
          req_valid_r[c] <= 1'b1;
          req_num_r[c]   <= req_num_nxt[c];
        end

        // Ingress credits go back one per cycle while the link is active
        owed_r[c] <= owed_r[c] + freed_num - cnt_t'(credit[c]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      o_cred_req_valid[c] = req_valid_r[c];
      o_cred_req_slots[c] = CRED_REQ_W'(1 + (int'(req_num_r[c]) << 2));
    end
  end

  // The pulse follows the link state in the same cycle, so no credit leaves
  // in the first cycle of a retrain.
  always_comb begin
    for (int c = 0; c < NCLS; c++) credit[c] = i_port_en && i_link_active && (owed_r[c] != '0);
  end

  assign o_msg_credit = credit;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < NCLS; c++) begin : g_assert
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      push[c] |-> (count_r[c] < cnt_t'(IQ_DEPTH)))
    else $error("hsd_msg_tx: class %0d ingress queue overflow", c);
    a_credit_sum :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      int'(owed_r[c]) + int'(count_r[c]) <= IQ_DEPTH)
    else $error("hsd_msg_tx: class %0d owes more credits than entries", c);
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      req_valid_r[c] && !i_cred_gnt[c] |=> req_valid_r[c] && $stable(
        req_num_r[c]
    ))
    else $error("hsd_msg_tx: class %0d request changed before its grant", c);
    a_granted_range :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      int'(granted_r[c]) + (req_valid_r[c] ? int'(req_num_r[c]) : 0) <= int'(count_r[c]))
    else $error("hsd_msg_tx: class %0d packs more messages than queued", c);
    a_gq_room :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      grant[c] |-> (gq_count_r[c] < 3'(GQ_DEPTH)))
    else $error("hsd_msg_tx: class %0d grant queue overflow", c);
  end
  a_wr_stall_data :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_rst_n && !i_link_clear && (wr_state_r == WR_DATA) && !i_wr_ready |=> $stable(
      ram_rdata
  ))
  else $error("hsd_msg_tx: held message changed during a stall");
`endif

endmodule
