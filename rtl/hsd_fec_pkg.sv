// ============================================================================
// hsd_fec_pkg.sv : lane FEC code, codeword map and GF(2^8) arithmetic
// ============================================================================

package hsd_fec_pkg;
  import hsd_pkg::*;

  // --------------------------------------------------------------------------
  // Code
  // --------------------------------------------------------------------------
  localparam int unsigned FEC_CODEWORDS = 2;
  localparam int unsigned FEC_CHECKS = 2;
  localparam int unsigned FEC_FULL_DATA = 32;
  localparam int unsigned FEC_HALF_DATA = 16;
  localparam int unsigned FEC_FULL_SYMBOLS = FEC_FULL_DATA + FEC_CHECKS;
  localparam int unsigned FEC_HALF_SYMBOLS = FEC_HALF_DATA + FEC_CHECKS;
  localparam int unsigned SYMBOL_W = 8;

  // Lane masks carry the parity lane above the data lanes
  localparam int unsigned FEC_LANES = NUM_DATA_LANES + 1;
  localparam int unsigned PARITY_LANE_BIT = NUM_DATA_LANES;

  typedef logic [SYMBOL_W-1:0] gf_t;
  typedef logic [FEC_LANES-1:0] fec_lanes_t;
  typedef logic [FEC_CODEWORDS-1:0] fec_flags_t;
  typedef logic [FEC_FULL_SYMBOLS-1:0] fec_positions_t;
  typedef gf_t [FEC_FULL_SYMBOLS-1:0] fec_symbols_t;

  typedef struct packed {
    gf_t s1;
    gf_t s0;
  } fec_syndrome_t;

  // --------------------------------------------------------------------------
  // GF(2^8), x^8 + x^4 + x^3 + x^2 + 1, alpha = x
  // --------------------------------------------------------------------------
  localparam gf_t GF_POLY_LOW = 8'h1D;

  function automatic gf_t gf_mul_alpha(input gf_t a);
    return {a[SYMBOL_W-2:0], 1'b0} ^ (a[SYMBOL_W-1] ? GF_POLY_LOW : '0);
  endfunction

  // With b constant this folds to one XOR tree per product bit
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    gf_t product;
    gf_t term;
    product = '0;
    term    = b;
    for (int i = 0; i < SYMBOL_W; i++) begin
      if (a[i]) product = product ^ term;
      term = gf_mul_alpha(term);
    end
    return product;
  endfunction

  function automatic gf_t gf_inv(input gf_t a);
    gf_t inverse;
    inverse = '0;
    for (int x = 1; x < 256; x++) begin
      if (gf_mul(a, gf_t'(x)) == 8'h01) inverse = gf_t'(x);
    end
    return inverse;
  endfunction

  function automatic fec_symbols_t gf_alpha_powers();
    fec_symbols_t powers;
    gf_t          value;
    value = 8'h01;
    for (int i = 0; i < FEC_FULL_SYMBOLS; i++) begin
      powers[i] = value;
      value     = gf_mul_alpha(value);
    end
    return powers;
  endfunction

  localparam fec_symbols_t ALPHA_POW = gf_alpha_powers();

  // c1 = (A + B) / (1 + alpha), where A and B are the data parts of the
  // syndromes at 1 and alpha
  localparam gf_t CHECK_SCALE = gf_inv(8'h03);

  // --------------------------------------------------------------------------
  // Codeword map
  // --------------------------------------------------------------------------
  // Position i of codeword w is byte 2 (i % 2) + w of lane word i / 2 - 1,
  // where lane -1 is the parity lane. Data symbol k sits at position k + 2.

  function automatic int unsigned fec_lane_of(input int unsigned position);
    return (position < FEC_CHECKS) ? PARITY_LANE_BIT : (position - FEC_CHECKS) / 2;
  endfunction

  function automatic int unsigned fec_byte_of(input int unsigned position, input int unsigned word);
    return 2 * (position % 2) + word;
  endfunction

  // Shortening at half width drops positions 18 to 33
  function automatic logic fec_in_codeword(input int unsigned position, input logic half);
    return position < (half ? FEC_HALF_SYMBOLS : FEC_FULL_SYMBOLS);
  endfunction

  function automatic gf_t fec_symbol(input data_words_t lanes, input word_t parity,
                                     input int unsigned word, input int unsigned position);
    int unsigned lane;
    int unsigned byte_index;
    lane       = fec_lane_of(position);
    byte_index = fec_byte_of(position, word);
    if (lane == PARITY_LANE_BIT) return parity[SYMBOL_W*byte_index+:SYMBOL_W];
    return lanes[lane][SYMBOL_W*byte_index+:SYMBOL_W];
  endfunction

  // Syndromes at 1 and alpha over the data symbols alone, which the encoder
  // and the decoder share. Half width zeroes the symbols of lanes 8 to 15.
  function automatic fec_syndrome_t fec_data_syndrome(input data_words_t lanes, input logic half,
                                                      input int unsigned word);
    fec_syndrome_t syndrome;
    gf_t           symbol;
    syndrome = '0;
    for (int k = 0; k < FEC_FULL_DATA; k++) begin
      symbol = fec_symbol(lanes, '0, word, k + FEC_CHECKS);
      if (half && k >= FEC_HALF_DATA) symbol = '0;
      syndrome.s0 = syndrome.s0 ^ symbol;
      syndrome.s1 = syndrome.s1 ^ gf_mul(symbol, ALPHA_POW[k+FEC_CHECKS]);
    end
    return syndrome;
  endfunction

  // Check symbols c0 and c1 that complete the data to a codeword
  function automatic logic [1:0][SYMBOL_W-1:0] fec_checks(input fec_syndrome_t data_syndrome);
    gf_t check1;
    check1 = gf_mul(data_syndrome.s0 ^ data_syndrome.s1, CHECK_SCALE);
    return {check1, data_syndrome.s0 ^ check1};
  endfunction

  // Syndromes of a whole received codeword
  function automatic fec_syndrome_t fec_syndrome(input data_words_t lanes, input word_t parity,
                                                 input logic half, input int unsigned word);
    fec_syndrome_t syndrome;
    gf_t           check0;
    gf_t           check1;
    syndrome    = fec_data_syndrome(lanes, half, word);
    check0      = fec_symbol(lanes, parity, word, 0);
    check1      = fec_symbol(lanes, parity, word, 1);
    syndrome.s0 = syndrome.s0 ^ check0 ^ check1;
    syndrome.s1 = syndrome.s1 ^ check0 ^ gf_mul_alpha(check1);
    return syndrome;
  endfunction

endpackage
