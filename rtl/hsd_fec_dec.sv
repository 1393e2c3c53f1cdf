// ============================================================================
// hsd_fec_dec.sv : lane FEC decoder, syndromes and single-symbol correction
// ============================================================================

module hsd_fec_dec
  import hsd_pkg::*;
  import hsd_fec_pkg::*;
#(
    localparam int unsigned WORD_BIT_W = $clog2(WORD_W)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_half,
    input  logic                             i_code,
    input  data_words_t                      i_word,
    input  logic        [NUM_DATA_LANES-1:0] i_valid,
    input  logic        [NUM_DATA_LANES-1:0] i_marker,
    input  word_t                            i_parity,
    input  logic                             i_parity_valid,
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
  // Stage 1: syndromes
  // ==========================================================================

  // Lanes 8 to 15 are outside the map at half width
  logic [NUM_DATA_LANES-1:0] map_lanes;
  logic                      map_valid;

  assign map_lanes = i_half ? NUM_DATA_LANES'({NUM_HALF_LANES{1'b1}}) : '1;
  assign map_valid = ((i_valid | ~map_lanes) == '1) && i_parity_valid;

  data_words_t                        word_1_r;
  word_t                              parity_1_r;
  logic          [NUM_DATA_LANES-1:0] valid_1_r;
  logic          [NUM_DATA_LANES-1:0] marker_1_r;
  logic                               half_1_r;
  logic                               code_1_r;
  fec_syndrome_t [ FEC_CODEWORDS-1:0] syndrome_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_1_r     <= '0;
      parity_1_r   <= '0;
      valid_1_r    <= '0;
      marker_1_r   <= '0;
      half_1_r     <= 1'b0;
      code_1_r     <= 1'b0;
      syndrome_1_r <= '0;
    end else begin
      word_1_r   <= i_word;
      parity_1_r <= i_parity;
      valid_1_r  <= i_valid;
      marker_1_r <= i_marker;
      half_1_r   <= i_half;
      code_1_r   <= i_code && map_valid;
      for (int w = 0; w < FEC_CODEWORDS; w++) begin
        syndrome_1_r[w] <= fec_syndrome(i_word, i_parity, i_half, w);
      end
    end
  end

  // ==========================================================================
  // Stage 2: location and correction
  // ==========================================================================

  // A single error of value e at position j gives s0 = e and s1 = e alpha^j,
  // so each position compares s1 with s0 alpha^j. Positions past the
  // shortened codeword never compare, which leaves their patterns
  // uncorrectable.
  fec_positions_t [FEC_CODEWORDS-1:0] hit;
  fec_flags_t                         clean;
  fec_flags_t                         found;
  data_words_t                        word_fixed;
  word_t                              parity_fixed;
  fec_lanes_t     [FEC_CODEWORDS-1:0] fix_lanes;

  always_comb begin
    for (int w = 0; w < FEC_CODEWORDS; w++) begin
      clean[w] = (syndrome_1_r[w] == '0);
      for (int j = 0; j < FEC_FULL_SYMBOLS; j++) begin
        hit[w][j] = code_1_r && (syndrome_1_r[w].s0 != '0) &&
            (syndrome_1_r[w].s1 == gf_mul(syndrome_1_r[w].s0, ALPHA_POW[j])) &&
            fec_in_codeword(j, half_1_r);
      end
      found[w] = (hit[w] != '0);
    end

    word_fixed   = word_1_r;
    parity_fixed = parity_1_r;
    fix_lanes    = '0;
    for (int w = 0; w < FEC_CODEWORDS; w++) begin
      for (int j = 0; j < FEC_FULL_SYMBOLS; j++) begin
        int unsigned                  lane;
        logic        [WORD_BIT_W-1:0] bits;
        lane = fec_lane_of(j);
        bits = WORD_BIT_W'(SYMBOL_W * fec_byte_of(j, w));
        if (hit[w][j]) begin
          fix_lanes[w][lane] = 1'b1;
          if (lane == PARITY_LANE_BIT) begin
            parity_fixed[bits+:SYMBOL_W] = parity_1_r[bits+:SYMBOL_W] ^ syndrome_1_r[w].s0;
          end else begin
            word_fixed[lane][bits+:SYMBOL_W] = word_1_r[lane][bits+:SYMBOL_W] ^ syndrome_1_r[w].s0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  data_words_t                      word_2_r;
  word_t                            parity_2_r;
  logic        [NUM_DATA_LANES-1:0] valid_2_r;
  logic        [NUM_DATA_LANES-1:0] marker_2_r;
  logic                             code_2_r;
  fec_flags_t                       corrected_2_r;
  fec_flags_t                       uncorrectable_2_r;
  fec_lanes_t  [ FEC_CODEWORDS-1:0] fix_lanes_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_2_r          <= '0;
      parity_2_r        <= '0;
      valid_2_r         <= '0;
      marker_2_r        <= '0;
      code_2_r          <= 1'b0;
      corrected_2_r     <= '0;
      uncorrectable_2_r <= '0;
      fix_lanes_2_r     <= '0;
    end else begin
      word_2_r          <= word_fixed;
      parity_2_r        <= parity_fixed;
      valid_2_r         <= valid_1_r;
      marker_2_r        <= marker_1_r;
      code_2_r          <= code_1_r;
      corrected_2_r     <= found;
      uncorrectable_2_r <= {FEC_CODEWORDS{code_1_r}} & ~clean & ~found;
      fix_lanes_2_r     <= fix_lanes;
    end
  end

  assign o_word          = word_2_r;
  assign o_parity        = parity_2_r;
  assign o_valid         = valid_2_r;
  assign o_marker        = marker_2_r;
  assign o_coded         = code_2_r;
  assign o_corrected     = corrected_2_r;
  assign o_uncorrectable = uncorrectable_2_r;
  assign o_fix_lanes     = fix_lanes_2_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic half_2_r;

  always_ff @(posedge i_clk) half_2_r <= half_1_r;

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({i_code, i_half}))
  else $error("hsd_fec_dec: code or half unknown");
  a_one_location :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(
      hit[0]
  ) && $onehot0(
      hit[1]
  ))
  else $error("hsd_fec_dec: two error locations in one codeword");
  a_flags_exclusive :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (o_corrected & o_uncorrectable) == '0)
  else $error("hsd_fec_dec: codeword both corrected and uncorrectable");
  a_flags_coded :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (o_corrected | o_uncorrectable) != '0 |-> o_coded)
  else $error("hsd_fec_dec: flag on a cycle that was not decoded");
  a_fix_lanes :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(
      o_fix_lanes[0]
  ) && $onehot0(
      o_fix_lanes[1]
  ) && (o_fix_lanes[0] != '0) == o_corrected[0] && (o_fix_lanes[1] != '0) == o_corrected[1])
  else $error("hsd_fec_dec: corrected lanes do not match the corrected flags");
  a_half_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    half_2_r |-> o_fix_lanes[0][NUM_DATA_LANES-1:NUM_HALF_LANES] == '0 &&
                 o_fix_lanes[1][NUM_DATA_LANES-1:NUM_HALF_LANES] == '0)
  else $error("hsd_fec_dec: correction outside the shortened codeword");
  a_pass :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !o_coded && $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> o_word == $past(
      i_word, 2
  ) && o_parity == $past(
      i_parity, 2
  ))
  else $error("hsd_fec_dec: word changed on a cycle that was not decoded");
`endif

endmodule
