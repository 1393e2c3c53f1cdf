// ============================================================================
// hsd_replay_props.sv : replay window, entry free and retransmission checks
// ============================================================================

module hsd_replay_props
  import hsd_pkg::*;
#(
    parameter int unsigned WINDOW_FLITS = REPLAY_FLITS
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_link_clear,
    input logic         i_hdr_valid,
    input logic         i_hdr_ack_valid,
    input seq_t         i_hdr_ack,
    input logic         flit_start,
    input replay_mode_e mode_r,
    input seq_t         base_r,
    input seq_t         base_nxt,
    input seq_t         next_r,
    input logic         inflight_r,
    input logic         a_valid_r,
    input logic         a_ack_valid_r,
    input seq_t         a_ack_r,
    input logic         c_free_r,
    input seq_t         c_base_r,
    input seq_t         seq_now,
    input seq_t         seq_r,
    input logic         pick_retx_r,
    input logic         retx_valid_r,
    input seq_t         retx_seq_r,
    input logic         i_pm_hold,
    input logic         o_pm_busy,
    input logic         c_gbn_r,
    input logic         replay_req_r,
    input seq_t         rp_r,
    input seq_t         next_nxt,
    input logic         inflight_nxt,
    input logic         o_evt_replay
);

  logic clear;
  seq_t count_now;

  assign clear     = !i_rst_n || i_link_clear;
  assign count_now = next_r - base_r;

  // ==========================================================================
  // Acks of the last two cycles
  // ==========================================================================

  logic ack_d1_r;
  logic ack_d2_r;
  seq_t ack_seq_d1_r;
  seq_t ack_seq_d2_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      ack_d1_r <= 1'b0;
      ack_d2_r <= 1'b0;
    end else begin
      ack_d1_r <= i_hdr_valid && i_hdr_ack_valid;
      ack_d2_r <= ack_d1_r;
    end
    ack_seq_d1_r <= i_hdr_ack;
    ack_seq_d2_r <= ack_seq_d1_r;
  end

  // Freed entries run from base_r up to base_nxt. The last of them must be
  // the flit acknowledged two cycles earlier, and it must have been sent.
  logic window_ok;
  logic free_ok;
  logic new_room_ok;
  logic retx_ok;

  assign window_ok = count_now <= seq_t'(WINDOW_FLITS);
  assign free_ok     = (base_nxt == base_r) ||
                       (ack_d2_r && (base_nxt == ack_seq_d2_r + seq_t'(1)) &&
                        (ack_seq_d2_r - base_r < count_now));
  assign new_room_ok = !(flit_start && (mode_r == RP_NEW)) || (count_now < seq_t'(WINDOW_FLITS));

  // A retransmission reads a flit that is still outstanding
  assign retx_ok = !(flit_start && (mode_r == RP_REPLAY) && pick_retx_r) ||
                   (seq_now - base_r < count_now);

  // ==========================================================================
  // Idle hold and busy
  // ==========================================================================

  // A flit decided while the hold was high is a null flit, and every replay
  // or retransmission state shows as busy. A NAK applied with nothing
  // outstanding, no new flit in flight and no replay running or queued
  // starts no replay: until the next new flit starts, no replayed flit is
  // decided and nothing becomes outstanding.
  logic hold_d_r;
  logic watch_r;
  logic nak_empty;
  logic pending;
  logic hold_ok;
  logic busy_ok;
  logic nak_empty_ok;

  assign nak_empty = c_gbn_r && (base_nxt == next_nxt) && !inflight_nxt && !retx_valid_r &&
                     (rp_r == next_r);
  assign pending = replay_req_r || retx_valid_r || (rp_r != next_r) || (mode_r == RP_REPLAY);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      hold_d_r <= 1'b0;
      watch_r  <= 1'b0;
    end else begin
      hold_d_r <= i_pm_hold;
      watch_r  <= (watch_r || nak_empty) && !(flit_start && (mode_r == RP_NEW));
    end
  end

  assign hold_ok = !hold_d_r || (mode_r == RP_NULL);
  assign busy_ok = o_pm_busy || !pending;
  assign nak_empty_ok = !watch_r || ((mode_r != RP_REPLAY) && (rp_r == next_r) &&
                                     (base_r == next_r) && !inflight_r && !o_evt_replay);

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  // The partner acknowledges only flits it has received, in order, so each
  // ack lies between the last one and the newest flit sent.
  logic started_r = 1'b0;
  seq_t last_ack_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (clear) last_ack_r <= '1;
    else if (i_hdr_valid && i_hdr_ack_valid) last_ack_r <= i_hdr_ack;
  end

  always @(*) begin
    if (!started_r) assume (!i_rst_n);
    if (i_hdr_valid && i_hdr_ack_valid)
      assume (i_hdr_ack - last_ack_r <= next_r - seq_t'(1) - last_ack_r);
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================

  always @(posedge i_clk) begin
    if (started_r && !clear) begin
      p_window : assert (window_ok);
      p_free_covered : assert (free_ok);
      p_new_room : assert (new_room_ok);
      p_retx_outstanding : assert (retx_ok);
      p_hold_null : assert (hold_ok);
      p_busy_covers : assert (busy_ok);
      p_nak_nothing_out : assert (nak_empty_ok);
    end
  end

  // Invariants of the ack pipeline and the window fill that let the
  // induction close. They are checked like the properties.
  always @(posedge i_clk) begin
    if (started_r && !clear) begin
      h_inflight_room : assert (!inflight_r || count_now < seq_t'(WINDOW_FLITS));
      h_new_room :
      assert (mode_r != RP_NEW || count_now < seq_t'(inflight_r ? WINDOW_FLITS - 1 : WINDOW_FLITS));
      h_stage_a : assert ((a_valid_r && a_ack_valid_r) == ack_d1_r);
      h_stage_a_seq : assert (!a_valid_r || a_ack_r == ack_seq_d1_r);
      h_stage_a_last : assert (!a_ack_valid_r || a_ack_r == last_ack_r);
      h_stage_c : assert (!c_free_r || (ack_d2_r && c_base_r == ack_seq_d2_r + seq_t'(1)));
      h_last_ack : assert (last_ack_r + seq_t'(1) - base_r <= count_now);
      h_stage_c_base : assert (!c_free_r || (c_base_r - base_r <= last_ack_r + seq_t'(1) - base_r));
      h_retx_entry : assert (!retx_valid_r || (retx_seq_r - base_r < count_now));
      h_retx_pick : assert (!(mode_r == RP_REPLAY && pick_retx_r) || (seq_r - base_r < count_now));
    end
  end
`else
  // ==========================================================================
  // Properties for simulation
  // ==========================================================================

  a_window :
  assert property (@(posedge i_clk) disable iff (clear) window_ok)
  else $error("hsd_replay_props: window over %0d flits", WINDOW_FLITS);
  a_free_covered :
  assert property (@(posedge i_clk) disable iff (clear) base_nxt != base_r |-> free_ok)
  else $error("hsd_replay_props: entry freed without an ack covering it");
  a_new_room :
  assert property (@(posedge i_clk) disable iff (clear)
    flit_start && (mode_r == RP_NEW) |-> count_now < seq_t'(WINDOW_FLITS))
  else $error("hsd_replay_props: new flit written into a full window");
  a_retx_outstanding :
  assert property (@(posedge i_clk) disable iff (clear) retx_ok)
  else $error("hsd_replay_props: retransmission of a flit not outstanding");
  a_hold_null :
  assert property (@(posedge i_clk) disable iff (clear) hold_ok)
  else $error("hsd_replay_props: flit other than null decided in the idle hold");
  a_busy_covers :
  assert property (@(posedge i_clk) disable iff (clear) busy_ok)
  else $error("hsd_replay_props: replay or retransmission pending while not busy");
  a_nak_nothing_out :
  assert property (@(posedge i_clk) disable iff (clear) nak_empty_ok)
  else $error("hsd_replay_props: NAK with nothing outstanding started a replay");
`endif

endmodule

bind hsd_replay hsd_replay_props #(.WINDOW_FLITS(WINDOW_FLITS)) u_props (.*);
