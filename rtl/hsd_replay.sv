// ============================================================================
// hsd_replay.sv : sequence numbering, replay buffer and go-back-N
// ============================================================================

module hsd_replay
  import hsd_pkg::*;
#(
    parameter  int unsigned NUM_MODULES        = 1,
    localparam int unsigned TRANSFERS_PER_FLIT = BEATS_PER_FLIT / NUM_MODULES,
    localparam int unsigned TRANSFER_IDX_W     = $clog2(TRANSFERS_PER_FLIT),
    localparam int unsigned WINDOW_FLITS       = REPLAY_FLITS * NUM_MODULES,
    localparam int unsigned COUNT_W            = $clog2(WINDOW_FLITS + 1)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_link_clear,
    input  logic                              i_link_active,
    input  logic                              i_replay_all,
    input  logic         [              11:0] i_timeout,
    output replay_mode_e                      o_mode,
    output seq_t                              o_seq,
    output beat_t        [   NUM_MODULES-1:0] o_beat,
    output flit_tags_t                        o_tags,
    input  logic                              i_beat_pre,
    input  logic         [TRANSFER_IDX_W-1:0] i_beat_pre_idx,
    input  logic                              i_new_beat_valid,
    input  logic         [TRANSFER_IDX_W-1:0] i_new_beat_idx,
    input  beat_t        [   NUM_MODULES-1:0] i_new_beat,
    input  logic                              i_new_flit_end,
    input  logic                              i_new_flit_data,
    input  flit_tags_t                        i_new_flit_tags,
    input  logic                              i_hdr_valid,
    input  logic                              i_hdr_ack_valid,
    input  seq_t                              i_hdr_ack,
    input  logic                              i_hdr_nak,
    output logic                              o_timeout_burst,
    output logic                              o_evt_nak_rcvd,
    output logic                              o_evt_replay,
    output logic                              o_evt_timeout,
    input  logic                              i_sel_mode,
    input  logic                              i_hdr_sel,
    output logic                              o_unacked_valid,
    output logic         [       COUNT_W-1:0] o_unacked_count,
    output logic                              o_evt_sel_nak_rcvd,
    output logic                              o_evt_retransmit,
    input  logic                              i_pm_hold,
    output logic                              o_pm_busy,
    output logic                              o_pm_unacked
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned ENTRY_W = $clog2(WINDOW_FLITS);
  localparam int unsigned BUF_DEPTH = WINDOW_FLITS * TRANSFERS_PER_FLIT;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned TIMER_W = 12;
  localparam int unsigned TIMEOUT_BURST = 4;
  localparam int unsigned BURST_W = $clog2(TIMEOUT_BURST);

  typedef logic [ENTRY_W-1:0] slot_idx_t;
  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;
  typedef logic [TRANSFER_IDX_W-1:0] transfer_idx_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  // Window: base_r is the oldest unacknowledged flit, next_r the next new
  // one, rp_r the next flit to replay (equal to next_r when not replaying).
  seq_t                       base_r;
  seq_t                       base_nxt;
  seq_t                       next_r;
  seq_t                       next_nxt;
  seq_t                       rp_r;
  seq_t                       rp_nxt;
  logic                       inflight_r;
  logic                       inflight_nxt;
  logic                       pm_unacked_r;
  slot_idx_t                  wr_slot_r;
  replay_mode_e               cur_mode_r;
  slot_idx_t                  cur_slot_r;
  logic                       replay_req_r;
  logic                       replay_req_nxt;

  // Retransmission queue of one flit
  logic                       retx_valid_r;
  logic                       retx_valid_nxt;
  seq_t                       retx_seq_r;
  seq_t                       retx_seq_nxt;
  logic                       retx_take;
  logic                       retx_live;
  replay_mode_e               cur_mode_nxt;
  logic                       pick_retx_r;
  logic                       pick_retx_nxt;

  // Registered decision for the next flit
  replay_mode_e               mode_r;
  replay_mode_e               mode_nxt;
  seq_t                       seq_r;
  seq_t                       seq_nxt;
  seq_t                       seq_alt_r;
  seq_t                       seq_alt_nxt;

  // Flit boundary
  logic                       flit_start;
  logic                       new_end;
  logic                       new_bump;
  seq_t                       seq_now;
  logic                       replay_start;
  logic                       replay_take;
  logic                       replay_nonempty;
  logic                       trigger;

  // Ack pipeline, stage A (header) and stage C (checked result)
  logic                       a_valid_r;
  logic                       a_ack_valid_r;
  seq_t                       a_ack_r;
  logic                       a_nak_r;
  logic                       a_sel_r;
  seq_t                       b_dist;
  seq_t                       b_count;
  logic                       b_free;
  seq_t                       b_target;
  logic                       b_sel;
  logic                       c_free_r;
  seq_t                       c_base_r;
  logic                       c_nak_r;
  logic                       c_gbn_r;
  logic                       c_sel_r;
  logic                       c_retx_r;
  seq_t                       c_target_r;
  seq_t                       c_free_dist;
  seq_t                       c_rp_dist;
  logic                       c_skip;

  // Window fill for the decision
  seq_t                       count_nxt;
  logic                       window_full;

  // Buffer and tags
  logic                       buf_read;
  logic                       buf_write;
  replay_mode_e               rd_mode;
  slot_idx_t                  rd_slot;
  buf_addr_t                  rd_addr;
  buf_addr_t                  wr_addr;
  flit_tags_t                 tag_mem_r        [WINDOW_FLITS];
  flit_tags_t                 tags_out_r;

  // Timer
  logic         [TIMER_W-1:0] timer_r;
  logic         [BURST_W-1:0] burst_r;
  logic                       timer_run;
  logic                       timer_fire;
  logic                       progress;
  logic                       evt_replay_r;
  logic                       evt_timeout_r;
  logic                       timeout_burst_r;
  logic                       evt_retransmit_r;

  // Outstanding count at a link clear
  seq_t                       window_count;
  logic                       unacked_valid_r;
  logic         [COUNT_W-1:0] unacked_count_r;

  // --------------------------------------------------------------------------
  // Flit boundary
  // --------------------------------------------------------------------------
  // A new flit ends in the flit start cycle at full width, so o_seq passes
  // its outcome through one multiplexer instead of a register.
  assign flit_start = i_beat_pre && (i_beat_pre_idx == '0);
  assign new_end    = i_new_flit_end && inflight_r;
  assign new_bump   = new_end && i_new_flit_data;
  assign seq_now    = new_bump ? seq_alt_r : seq_r;

  assign replay_start = flit_start && (mode_r == RP_NULL) && replay_req_r;
  assign replay_take  = flit_start && (mode_r == RP_REPLAY) && !pick_retx_r;
  assign retx_take    = flit_start && (mode_r == RP_REPLAY) && pick_retx_r;

  // --------------------------------------------------------------------------
  // Ack pipeline
  // --------------------------------------------------------------------------
  // Stage B reads the window and stage C writes it. Acks of one receiver
  // only move forward, so a stage B check against a base that stage C is
  // about to advance is still correct. The older ack of an IDLE flit comes
  // a whole flit after the newer one, when it already lies below the base.
  assign b_dist  = a_ack_r - base_r;
  assign b_count = next_r - base_r;
  assign b_free  = a_valid_r && a_ack_valid_r && (b_dist < b_count);

  // A selective NAK without a valid ack names flit 0, the first after the
  // link clear, because nothing can have been acknowledged before it.
  assign b_target = a_ack_valid_r ? a_ack_r + SEQ_W'(1) : '0;
  assign b_sel    = a_valid_r && a_nak_r && a_sel_r && i_sel_mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      a_valid_r     <= 1'b0;
      a_ack_valid_r <= 1'b0;
      a_ack_r       <= '0;
      a_nak_r       <= 1'b0;
      a_sel_r       <= 1'b0;
      c_free_r      <= 1'b0;
      c_base_r      <= '0;
      c_nak_r       <= 1'b0;
      c_gbn_r       <= 1'b0;
      c_sel_r       <= 1'b0;
      c_retx_r      <= 1'b0;
      c_target_r    <= '0;
    end else begin
      a_valid_r <= i_hdr_valid;
      if (i_hdr_valid) begin
        a_ack_valid_r <= i_hdr_ack_valid;
        a_ack_r       <= i_hdr_ack;
        a_nak_r       <= i_hdr_nak;
        a_sel_r       <= i_hdr_sel;
      end
      c_free_r <= b_free;
      if (b_free) c_base_r <= a_ack_r + SEQ_W'(1);
      c_nak_r  <= a_valid_r && a_nak_r;
      c_gbn_r  <= a_valid_r && a_nak_r && !b_sel;
      c_sel_r  <= a_valid_r && a_nak_r && a_sel_r;
      c_retx_r <= b_sel;
      if (b_sel) c_target_r <= b_target;
    end
  end

  // An ack that overtakes the replay moves the replay on, so that a replay
  // never starts a flit that is already freed.
  assign c_free_dist     = c_base_r - base_r;
  assign c_rp_dist       = rp_r - base_r;
  assign c_skip          = c_free_r && (c_free_dist > c_rp_dist);
  assign base_nxt        = c_free_r ? c_base_r : base_r;
  assign progress        = c_free_r;

  // --------------------------------------------------------------------------
  // Window pointers
  // --------------------------------------------------------------------------
  // A NAK whose own ack leaves nothing outstanding still requests a replay.
  // The request costs one null flit and starts no replay, and it wakes an
  // idle transmitter, which the partner's open NAK episode needs.
  assign next_nxt        = new_bump ? next_r + SEQ_W'(1) : next_r;
  assign replay_nonempty = (base_nxt != next_nxt);
  assign trigger         = c_gbn_r || timer_fire || i_replay_all;
  assign replay_req_nxt  = (replay_req_r && !replay_start) || trigger;
  assign inflight_nxt    = (flit_start && (mode_r == RP_NEW)) || (inflight_r && !new_end);

  always_comb begin
    if (replay_start) rp_nxt = base_nxt;
    else if (c_skip) rp_nxt = c_base_r;
    else if (replay_take) rp_nxt = rp_r + SEQ_W'(1);
    else if (new_bump && (rp_r == next_r)) rp_nxt = rp_r + SEQ_W'(1);
    else rp_nxt = rp_r;
  end

  // --------------------------------------------------------------------------
  // Retransmission queue
  // --------------------------------------------------------------------------
  // One entry is enough. A selective NAK frees every flit before the one it
  // names, so a later NAK only replaces an entry that is no longer
  // outstanding. A go-back-N replay that starts resends the entry and
  // empties it.
  always_comb begin
    retx_valid_nxt = retx_valid_r && !retx_take;
    retx_seq_nxt   = retx_seq_r;
    if (c_retx_r) begin
      retx_valid_nxt = 1'b1;
      retx_seq_nxt   = c_target_r;
    end
    if (replay_start) retx_valid_nxt = 1'b0;

    // An entry that an ack has freed is dropped unsent. The check uses the
    // registered next number to keep the new flit's end off this path.
    retx_live = retx_valid_nxt && ((retx_seq_nxt - base_nxt) < (next_r - base_nxt));
    if (!retx_live) retx_valid_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      base_r       <= '0;
      next_r       <= '0;
      rp_r         <= '0;
      inflight_r   <= 1'b0;
      wr_slot_r    <= '0;
      cur_mode_r   <= RP_NULL;
      cur_slot_r   <= '0;
      replay_req_r <= 1'b0;
      retx_valid_r <= 1'b0;
      retx_seq_r   <= '0;
    end else begin
      base_r       <= base_nxt;
      next_r       <= next_nxt;
      rp_r         <= rp_nxt;
      inflight_r   <= inflight_nxt;
      replay_req_r <= replay_req_nxt;
      retx_valid_r <= retx_valid_nxt;
      retx_seq_r   <= retx_seq_nxt;
      if (flit_start) begin
        cur_mode_r <= mode_r;
        cur_slot_r <= seq_now[ENTRY_W-1:0];
      end
      if (flit_start && (mode_r == RP_NEW)) wr_slot_r <= seq_now[ENTRY_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Next flit decision
  // --------------------------------------------------------------------------
  // Decided from next-state values, because at half width a new flit ends
  // in the cycle before the flit start. One new flit in flight is counted
  // as data until it ends.
  assign count_nxt = next_nxt - base_nxt;
  assign window_full = inflight_nxt ? (count_nxt >= SEQ_W'(WINDOW_FLITS - 1))
                                    : (count_nxt >= SEQ_W'(WINDOW_FLITS));

  // A retransmission cannot follow a new flit directly, whose last beat is
  // written in the start cycle of the next flit. A null flit shows the number
  // of the next new data flit, which moves on when a data flit ends in the
  // flit start cycle.
  assign cur_mode_nxt = flit_start ? mode_r : cur_mode_r;

  always_comb begin
    mode_nxt      = RP_NULL;
    seq_nxt       = next_nxt;
    seq_alt_nxt   = next_nxt + SEQ_W'(1);
    pick_retx_nxt = 1'b0;
    if (!i_link_active || replay_req_nxt || i_pm_hold) begin
      mode_nxt = RP_NULL;
    end else if (retx_live && (cur_mode_nxt != RP_NEW)) begin
      mode_nxt      = RP_REPLAY;
      seq_nxt       = retx_seq_nxt;
      seq_alt_nxt   = retx_seq_nxt;
      pick_retx_nxt = 1'b1;
    end else if (retx_live) begin
      mode_nxt = RP_NULL;
    end else if (rp_nxt != next_nxt) begin
      mode_nxt    = RP_REPLAY;
      seq_nxt     = rp_nxt;
      seq_alt_nxt = rp_nxt;
    end else if (!window_full) begin
      mode_nxt = RP_NEW;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      mode_r      <= RP_NULL;
      seq_r       <= '0;
      seq_alt_r   <= '0;
      pick_retx_r <= 1'b0;
    end else begin
      mode_r      <= mode_nxt;
      seq_r       <= seq_nxt;
      seq_alt_r   <= seq_alt_nxt;
      pick_retx_r <= pick_retx_nxt;
    end
  end

  assign o_mode = mode_r;
  assign o_seq = seq_now;

  // --------------------------------------------------------------------------
  // Replay buffer
  // --------------------------------------------------------------------------
  assign rd_mode = (i_beat_pre_idx == '0) ? mode_r : cur_mode_r;
  assign rd_slot = (i_beat_pre_idx == '0) ? seq_now[ENTRY_W-1:0] : cur_slot_r;
  assign buf_read = i_beat_pre && (rd_mode == RP_REPLAY);
  assign buf_write = i_new_beat_valid && inflight_r;
  assign rd_addr = {rd_slot, i_beat_pre_idx};
  assign wr_addr = {wr_slot_r, i_new_beat_idx};

  // Every bank takes the same enable and address in every cycle, so a
  // transfer moves its beats together. Bank 0 keeps the instance name of the
  // single-module buffer.
  logic      buf_en;
  buf_addr_t buf_addr;

  assign buf_en   = buf_read || buf_write;
  assign buf_addr = buf_write ? wr_addr : rd_addr;

  hsd_ram_1p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(BEAT_W)
  ) u_buf (
      .i_clk  (i_clk),
      .i_en   (buf_en),
      .i_we   (buf_write),
      .i_addr (buf_addr),
      .i_wdata(i_new_beat[0]),
      .o_rdata(o_beat[0])
  );

  for (genvar bank = 1; bank < NUM_MODULES; bank++) begin : g_bank
    hsd_ram_1p #(
        .DEPTH(BUF_DEPTH),
        .WIDTH(BEAT_W)
    ) u_buf (
        .i_clk  (i_clk),
        .i_en   (buf_en),
        .i_we   (buf_write),
        .i_addr (buf_addr),
        .i_wdata(i_new_beat[bank]),
        .o_rdata(o_beat[bank])
    );
  end

  // Tags
  always_ff @(posedge i_clk) begin
    if (new_bump) tag_mem_r[wr_slot_r] <= i_new_flit_tags;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tags_out_r <= {BEATS_PER_FLIT{TAG_NONE}};
    end else if (buf_read) begin
      tags_out_r <= tag_mem_r[rd_slot];
    end
  end

  assign o_tags = tags_out_r;

  // --------------------------------------------------------------------------
  // Replay timer
  // --------------------------------------------------------------------------
  // A zero timeout disables the timer. It restarts while the link is not
  // active, because a retrain replays everything on its return anyway.
  assign timer_run = i_link_active && (next_r != base_r) && !progress && (i_timeout != '0);
  assign timer_fire = timer_run && (timer_r + TIMER_W'(1) >= i_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      timer_r         <= '0;
      burst_r         <= '0;
      timeout_burst_r <= 1'b0;
    end else begin
      timeout_burst_r <= 1'b0;
      if (progress || (next_r == base_r) || timer_fire || !i_link_active) timer_r <= '0;
      else if (timer_run) timer_r <= timer_r + TIMER_W'(1);

      if (progress) begin
        burst_r <= '0;
      end else if (timer_fire) begin
        if (burst_r == BURST_W'(TIMEOUT_BURST - 1)) begin
          burst_r         <= '0;
          timeout_burst_r <= 1'b1;
        end else begin
          burst_r <= burst_r + BURST_W'(1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      evt_replay_r     <= 1'b0;
      evt_timeout_r    <= 1'b0;
      evt_retransmit_r <= 1'b0;
    end else begin
      evt_replay_r     <= replay_start && replay_nonempty;
      evt_timeout_r    <= timer_fire;
      evt_retransmit_r <= retx_take;
    end
  end

  // A replay or retransmission requested, queued or running
  assign o_pm_busy          = replay_req_r || retx_valid_r || (rp_r != next_r);

  assign o_evt_nak_rcvd     = c_nak_r;
  assign o_evt_sel_nak_rcvd = c_sel_r;
  assign o_evt_replay       = evt_replay_r;
  assign o_evt_retransmit   = evt_retransmit_r;
  assign o_evt_timeout      = evt_timeout_r;
  assign o_timeout_burst    = timeout_burst_r;

  // --------------------------------------------------------------------------
  // Outstanding count at a link clear
  // --------------------------------------------------------------------------
  // Taken in the cycle of the clear pulse, so only reset clears these. A new
  // flit still being sent is counted, because the transmitter has taken its
  // chunks from the egress queues.
  assign window_count       = next_r - base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unacked_valid_r <= 1'b0;
      unacked_count_r <= '0;
      pm_unacked_r    <= 1'b0;
    end else begin
      unacked_valid_r <= i_link_clear;
      pm_unacked_r    <= (next_nxt != base_nxt);
      if (i_link_clear) unacked_count_r <= window_count[COUNT_W-1:0] + COUNT_W'(inflight_r);
    end
  end

  assign o_unacked_valid = unacked_valid_r;
  assign o_unacked_count = unacked_count_r;
  assign o_pm_unacked    = pm_unacked_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (NUM_MODULES != 1 && NUM_MODULES != 2) begin : g_modules_check
    $error("hsd_replay: NUM_MODULES must be 1 or 2");
  end

  seq_t count_now;
  assign count_now = window_count;

  a_window_limit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) count_now <= SEQ_W'(WINDOW_FLITS))
  else $error("hsd_replay: window over %0d flits", WINDOW_FLITS);

  // Headers two cycles back, for the free check
  logic ack_d1_r;
  logic ack_d2_r;
  seq_t ack_seq_d1_r;
  seq_t ack_seq_d2_r;
  logic base_moved;
  logic base_moved_ok;

  always_ff @(posedge i_clk) begin
    ack_d1_r     <= i_hdr_valid && i_hdr_ack_valid;
    ack_d2_r     <= ack_d1_r;
    ack_seq_d1_r <= i_hdr_ack;
    ack_seq_d2_r <= ack_seq_d1_r;
  end

  assign base_moved = (base_nxt != base_r);
  assign base_moved_ok = ack_d2_r && (base_nxt == ack_seq_d2_r + SEQ_W'(1)) &&
                         (base_nxt - base_r <= count_now);

  // The base moves only to one past an ack that arrived two cycles earlier
  // and covered an outstanding flit.
  a_free_after_ack :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    base_moved |-> base_moved_ok)
  else $error("hsd_replay: entry freed without an ack covering it");

  a_buf_port :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(buf_read && buf_write))
  else $error("hsd_replay: replay buffer read and written in one cycle");

  a_new_closed :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    flit_start && inflight_r |-> i_new_flit_end)
  else $error("hsd_replay: new flit still open at the next flit start");

  a_end_inflight :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    (i_new_flit_end || i_new_beat_valid) |-> inflight_r)
  else $error("hsd_replay: new flit beat without a new flit");

  a_replay_in_window :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    (replay_take || retx_take) |-> (seq_now - base_r < count_now))
  else $error("hsd_replay: replay of a flit outside the window");

  a_retx_outstanding :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    retx_valid_r |-> (retx_seq_r - base_r < count_now))
  else $error("hsd_replay: queued retransmission not outstanding");

  a_retx_after_gap :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    retx_take |-> (cur_mode_r != RP_NEW))
  else $error("hsd_replay: retransmission directly after a new flit");

  a_new_room :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    flit_start && (mode_r == RP_NEW) |-> (count_now < SEQ_W'(WINDOW_FLITS)))
  else $error("hsd_replay: new flit with the window full");

  transfer_idx_t last_pre_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) last_pre_idx_r <= transfer_idx_t'(TRANSFERS_PER_FLIT - 1);
    else if (i_beat_pre) last_pre_idx_r <= i_beat_pre_idx;
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    i_beat_pre |-> (i_beat_pre_idx == last_pre_idx_r + transfer_idx_t'(1)))
  else $error("hsd_replay: beat index out of order");

  logic hold_d_r;

  always_ff @(posedge i_clk) hold_d_r <= i_pm_hold;

  a_hold_null :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    flit_start && hold_d_r |-> (mode_r == RP_NULL))
  else $error("hsd_replay: flit other than null during the idle hold");

  a_busy_replay :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    (mode_r == RP_REPLAY) || replay_req_r |-> o_pm_busy)
  else $error("hsd_replay: replay pending while not busy");

  a_empty_replay :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
    replay_start && !replay_nonempty |=> (rp_r == next_r))
  else $error("hsd_replay: replay started with nothing outstanding");

  // Selective replay
  cp_retransmit :
  cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) retx_take);
  cp_sel_nak_stale :
  cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    c_retx_r && ((c_target_r - base_nxt) >= (next_r - base_nxt)));
  cp_sel_nak_in_replay :
  cover property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) c_retx_r && rp_r != next_r);
`endif

endmodule
