// ============================================================================
// hsd_fec_pair.sv : FEC encoder and decoder joined by an error channel
// ============================================================================

module hsd_fec_pair
  import hsd_pkg::*;
  import hsd_fec_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_half,
    input  logic                             i_code,
    input  data_words_t                      i_word,
    input  word_t                            i_pass,
    input  data_words_t                      i_err_word,
    input  word_t                            i_err_parity,
    input  logic        [NUM_DATA_LANES-1:0] i_valid,
    input  logic        [NUM_DATA_LANES-1:0] i_marker,
    input  logic                             i_parity_valid,
    input  logic                             i_skip,
    output data_words_t                      o_enc_word,
    output word_t                            o_enc_parity,
    output data_words_t                      o_word,
    output logic        [NUM_DATA_LANES-1:0] o_valid,
    output logic        [NUM_DATA_LANES-1:0] o_marker,
    output word_t                            o_parity,
    output logic                             o_coded,
    output fec_flags_t                       o_corrected,
    output fec_flags_t                       o_uncorrectable,
    output fec_lanes_t  [ FEC_CODEWORDS-1:0] o_fix_lanes
);

  // ==========================================================================
  // Encoder
  // ==========================================================================

  hsd_fec_enc u_enc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_half  (i_half),
      .i_code  (i_code),
      .i_word  (i_word),
      .i_pass  (i_pass),
      .o_word  (o_enc_word),
      .o_parity(o_enc_parity)
  );

  // ==========================================================================
  // Channel
  // ==========================================================================

  // The decoder's controls follow the encoder's lane register, and the
  // channel's errors, valid flags and markers are aligned with its output.
  logic        half_r;
  logic        code_r;
  logic        dec_code;
  data_words_t rx_word;
  word_t       rx_parity;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
      code_r <= 1'b0;
    end else begin
      half_r <= i_half;
      code_r <= i_code;
    end
  end

  assign dec_code  = code_r && !i_skip;
  assign rx_word   = o_enc_word ^ i_err_word;
  assign rx_parity = o_enc_parity ^ i_err_parity;

  // ==========================================================================
  // Decoder
  // ==========================================================================

  hsd_fec_dec u_dec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_half         (half_r),
      .i_code         (dec_code),
      .i_word         (rx_word),
      .i_valid        (i_valid),
      .i_marker       (i_marker),
      .i_parity       (rx_parity),
      .i_parity_valid (i_parity_valid),
      .o_word         (o_word),
      .o_valid        (o_valid),
      .o_marker       (o_marker),
      .o_parity       (o_parity),
      .o_coded        (o_coded),
      .o_corrected    (o_corrected),
      .o_uncorrectable(o_uncorrectable),
      .o_fix_lanes    (o_fix_lanes)
  );

endmodule
