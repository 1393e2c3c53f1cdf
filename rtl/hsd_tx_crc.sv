// ============================================================================
// hsd_tx_crc.sv : parallel CRC-32 step over whole bytes
// ============================================================================

module hsd_tx_crc
  import hsd_pkg::*;
#(
    parameter  int unsigned NBYTES = 64,
    localparam int unsigned DATA_W = 8 * NBYTES,
    localparam int unsigned IN_W   = DATA_W + 32
) (
    input  crc_t              i_crc,
    input  logic [DATA_W-1:0] i_data,
    output crc_t              o_crc
);

  // Each output bit is the parity of a fixed set of input bits. The sets are
  // found at elaboration by running the serial register on symbolic masks,
  // so synthesis sees one balanced XOR tree per bit.
  typedef logic [IN_W-1:0] mask_t;
  typedef mask_t [31:0] mask_set_t;

  function automatic mask_set_t crc_masks();
    mask_set_t state;
    mask_t     feedback;
    for (int i = 0; i < 32; i++) begin
      state[i]    = '0;
      state[i][i] = 1'b1;
    end
    for (int b = 0; b < int'(DATA_W); b++) begin
      feedback       = state[0];
      feedback[32+b] = feedback[32+b] ^ 1'b1;
      for (int i = 0; i < 31; i++) begin
        state[i] = state[i+1] ^ (CRC32_POLY_REFL[i] ? feedback : '0);
      end
      state[31] = CRC32_POLY_REFL[31] ? feedback : '0;
    end
    return state;
  endfunction

  localparam mask_set_t MASKS = crc_masks();

  logic [IN_W-1:0] crc_in;

  assign crc_in = {i_data, i_crc};

  always_comb begin
    for (int i = 0; i < 32; i++) o_crc[i] = ^(crc_in & MASKS[i]);
  end

endmodule
