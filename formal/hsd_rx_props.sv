// ============================================================================
// hsd_rx_props.sv : receive sequence order and ack checks
// ============================================================================

module hsd_rx_props
  import hsd_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_link_clear,
    input logic      o_ack_valid,
    input seq_t      o_ack_seq,
    input logic      good,
    input logic      accept,
    input flit_hdr_t hdr,
    input seq_t      expected_r
);

  logic clear;

  assign clear = !i_rst_n || i_link_clear;

  // ==========================================================================
  // Reference count of accepted flits
  // ==========================================================================

  // Flits are numbered from zero after every clear. Accepting exactly the
  // next number each time means that no number is skipped or taken twice.
  seq_t accepted_r;
  logic any_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      accepted_r <= '0;
      any_r      <= 1'b0;
    end else if (accept) begin
      accepted_r <= accepted_r + seq_t'(1);
      any_r      <= 1'b1;
    end
  end

  logic next_data;
  logic order_ok;
  logic taken_ok;
  logic ack_ok;

  assign next_data = good && hdr.is_data && (hdr.seq == accepted_r);
  assign order_ok  = !accept || next_data;
  assign taken_ok  = !next_data || accept;
  assign ack_ok    = (o_ack_valid == any_r) && (!any_r || (o_ack_seq == accepted_r - seq_t'(1)));

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always @(*) begin
    if (!started_r) assume (!i_rst_n);
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================

  always @(posedge i_clk) begin
    if (started_r && !clear) begin
      p_in_order : assert (order_ok);
      p_next_taken : assert (taken_ok);
      p_ack : assert (ack_ok);
    end
  end

  // The expected number follows the reference count, which lets the
  // induction close
  always @(posedge i_clk) begin
    if (started_r && !clear) h_expected : assert (expected_r == accepted_r);
  end
`else
  // ==========================================================================
  // Properties for simulation
  // ==========================================================================

  a_in_order :
  assert property (@(posedge i_clk) disable iff (clear) accept |-> next_data)
  else $error("hsd_rx_props: accepted flit %0d, expected %0d", hdr.seq, accepted_r);
  a_next_taken :
  assert property (@(posedge i_clk) disable iff (clear) next_data |-> accept)
  else $error("hsd_rx_props: good flit %0d not accepted", hdr.seq);
  a_ack :
  assert property (@(posedge i_clk) disable iff (clear) ack_ok)
  else $error("hsd_rx_props: ack %0d differs from the last accepted flit", o_ack_seq);
`endif

endmodule

bind hsd_rx hsd_rx_props u_props (.*);
