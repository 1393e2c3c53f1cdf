// ============================================================================
// hsd_ram_1p_free.sv : RAM wrapper with free read data
// ============================================================================

// Replaces the replay buffer storage in the proofs. The read data is left
// undriven so that the proof script turns it into a free input.
module hsd_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

endmodule
