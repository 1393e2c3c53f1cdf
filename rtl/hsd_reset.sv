// ============================================================================
// hsd_reset.sv : registered reset copies
// ============================================================================

module hsd_reset #(
    parameter int unsigned COPIES = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic [COPIES-1:0] o_rst_n
);

  // Each copy carries keep so that synthesis does not join the copies, which
  // all load the same value, back into one register with their whole fan-out.
  (* keep *) logic [COPIES-1:0] rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= {COPIES{i_rst_n}};
  end

  assign o_rst_n = rst_n_r;

endmodule
