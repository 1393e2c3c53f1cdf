// ============================================================================
// hsd_rx_props.sv : receive order, reorder buffer and release checks
// ============================================================================

module hsd_rx_props
  import hsd_pkg::*;
#(
    localparam int unsigned ENTRY_W = $clog2(REORDER_FLITS)
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_clear,
    input logic                          i_active,
    input logic                          i_sel_mode,
    input logic                          i_good,
    input seq_t                          i_seq,
    input logic                          i_is_data,
    input logic                          o_accept,
    input logic                          o_ack_valid,
    input seq_t                          o_ack_seq,
    input logic                          advance,
    input logic                          store,
    input logic                          fits,
    input logic                          busy,
    input logic                          release_go,
    input beat_idx_t                     rel_idx_r,
    input seq_t                          expected_r,
    input seq_t                          release_r,
    input logic      [REORDER_FLITS-1:0] held_r,
    input logic                          fallback_r
);

  localparam beat_idx_t LAST_BEAT = beat_idx_t'(BEATS_PER_FLIT - 1);

  logic clear;

  assign clear = !i_rst_n || i_clear;

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  // Flits are numbered from zero after every clear. Accepting and releasing
  // exactly the next number each time means that no number is skipped or
  // taken twice, and that release follows acceptance in order.
  seq_t accepted_r;
  seq_t released_r;
  logic any_r;
  seq_t [REORDER_FLITS-1:0] stored_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      accepted_r <= '0;
      released_r <= '0;
      any_r      <= 1'b0;
    end else begin
      if (o_accept || advance) begin
        accepted_r <= accepted_r + seq_t'(1);
        any_r      <= 1'b1;
      end
      if ((!i_sel_mode && o_accept) || (release_go && rel_idx_r == LAST_BEAT))
        released_r <= released_r + seq_t'(1);
    end
  end

  // Number of the flit last stored in each buffer slot
  always_ff @(posedge i_clk) begin
    if (store) stored_r[i_seq[ENTRY_W-1:0]] <= i_seq;
  end

  seq_t backlog;
  seq_t span_ref;
  logic next_data;
  logic order_ok;
  logic advance_ok;
  logic taken_ok;
  logic ack_ok;
  logic release_ok;
  logic store_ok;
  logic window_ok;

  assign backlog = accepted_r - released_r;
  assign span_ref = i_seq - released_r;
  assign next_data = i_good && i_is_data && (i_seq == accepted_r);
  assign order_ok = !o_accept || next_data;
  assign advance_ok = !advance || (stored_r[accepted_r[ENTRY_W-1:0]] == accepted_r);
  assign ack_ok = (o_ack_valid == any_r) && (!any_r || (o_ack_seq == accepted_r - seq_t'(1)));
  assign window_ok = backlog <= seq_t'(REORDER_FLITS);

  // A good data flit that carries the next number is taken, unless the
  // buffer is full or the same flit is already held
  assign taken_ok = !next_data || o_accept
                 || (!i_sel_mode && busy)
                 || (i_sel_mode && (span_ref >= seq_t'(REORDER_FLITS)
                                    || held_r[accepted_r[ENTRY_W-1:0]]));

  // A released flit was accepted and its slot still holds it
  assign release_ok = !release_go
                   || (backlog != '0 && stored_r[released_r[ENTRY_W-1:0]] == released_r);

  // A store never lands on the slot of an accepted flit not yet released
  assign store_ok = !store || (span_ref >= backlog && span_ref < seq_t'(REORDER_FLITS));

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_r = 1'b0;
  logic sel_mode_r;
  logic active_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    sel_mode_r <= i_sel_mode;
    active_r   <= i_active;
  end

  // The mode changes only in training, a cycle or more after the link left
  // the active state
  always @(*) begin
    if (!started_r) assume (!i_rst_n);
    if (started_r && (i_active || active_r)) assume (i_sel_mode == sel_mode_r);
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================

  always @(posedge i_clk) begin
    if (started_r && !clear) begin
      p_in_order : assert (order_ok);
      p_advance : assert (advance_ok);
      p_next_taken : assert (taken_ok);
      p_ack : assert (ack_ok);
      p_release : assert (release_ok);
      p_store : assert (store_ok);
      p_window : assert (window_ok);
    end
  end

  // The pointers follow the reference counts, and every held or accepted
  // slot holds the flit of its place in the window, which lets the
  // induction close
  always @(posedge i_clk) begin
    if (started_r && !clear) begin
      h_expected : assert (expected_r == accepted_r);
      h_release : assert (release_r == released_r);
      h_idle : assert (release_go || rel_idx_r == '0);
      h_gbn : assert (i_sel_mode || held_r == '0);
      h_fallback : assert (!fallback_r || held_r == '0);
    end
  end

  for (genvar i = 0; i < REORDER_FLITS; i++) begin : g_slot
    logic [ENTRY_W-1:0] offset;
    seq_t               place;
    seq_t               number;

    assign offset = ENTRY_W'(i) - released_r[ENTRY_W-1:0];
    assign place  = seq_t'(offset);
    assign number = released_r + place;

    always @(posedge i_clk) begin
      if (started_r && !clear) begin
        if (place < backlog) h_accepted : assert (stored_r[i] == number);
        if (held_r[i]) begin
          h_held_place : assert (place >= backlog);
          h_held : assert (stored_r[i] == number);
        end
      end
    end
  end
`else
  // ==========================================================================
  // Properties for simulation
  // ==========================================================================

  a_in_order :
  assert property (@(posedge i_clk) disable iff (clear) order_ok)
  else $error("hsd_rx_props: accepted flit %0d, expected %0d", i_seq, accepted_r);
  a_advance :
  assert property (@(posedge i_clk) disable iff (clear) advance_ok)
  else $error("hsd_rx_props: advanced over a slot that does not hold flit %0d", accepted_r);
  a_next_taken :
  assert property (@(posedge i_clk) disable iff (clear) taken_ok)
  else $error("hsd_rx_props: good flit %0d not accepted", i_seq);
  a_ack :
  assert property (@(posedge i_clk) disable iff (clear) ack_ok)
  else $error("hsd_rx_props: ack %0d differs from the last accepted flit", o_ack_seq);
  a_release :
  assert property (@(posedge i_clk) disable iff (clear) release_ok)
  else $error("hsd_rx_props: release of flit %0d out of order", released_r);
  a_store :
  assert property (@(posedge i_clk) disable iff (clear) store_ok)
  else $error("hsd_rx_props: flit %0d stored over an accepted flit", i_seq);
  a_window :
  assert property (@(posedge i_clk) disable iff (clear) window_ok)
  else $error("hsd_rx_props: %0d flits accepted and not released", backlog);
`endif

endmodule

bind hsd_rx_reorder hsd_rx_props u_props (.*);
