// ============================================================================
// hsd_fec_enc.sv : lane FEC encoder with its lane register
// ============================================================================

module hsd_fec_enc
  import hsd_pkg::*;
  import hsd_fec_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_half,
    input  logic        i_code,
    input  data_words_t i_word,
    input  word_t       i_pass,
    output data_words_t o_word,
    output word_t       o_parity
);

  // ==========================================================================
  // Check symbols of both codewords
  // ==========================================================================

  word_t parity;

  always_comb begin
    for (int w = 0; w < FEC_CODEWORDS; w++) begin
      logic [1:0][SYMBOL_W-1:0] checks;
      checks = fec_checks(fec_data_syndrome(i_word, i_half, w));
      for (int c = 0; c < FEC_CHECKS; c++) begin
        parity[SYMBOL_W*fec_byte_of(c, w)+:SYMBOL_W] = checks[c];
      end
    end
  end

  // ==========================================================================
  // Lane register
  // ==========================================================================

  data_words_t word_r;
  word_t       parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r   <= '0;
      parity_r <= '0;
    end else begin
      word_r   <= i_word;
      parity_r <= i_code ? parity : i_pass;
    end
  end

  assign o_word   = word_r;
  assign o_parity = parity_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic code_r;
  logic half_r;
  fec_syndrome_t [FEC_CODEWORDS-1:0] out_syndrome;

  always_ff @(posedge i_clk) begin
    code_r <= i_rst_n && i_code;
    half_r <= i_half;
  end

  always_comb begin
    for (int w = 0; w < FEC_CODEWORDS; w++) begin
      out_syndrome[w] = fec_syndrome(o_word, o_parity, half_r, w);
    end
  end

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({i_code, i_half}))
  else $error("hsd_fec_enc: code or half unknown");
  a_codeword :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) code_r |-> out_syndrome == '0)
  else $error("hsd_fec_enc: coded cycle is not a codeword");
`endif

endmodule
