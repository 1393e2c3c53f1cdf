// ============================================================================
// hsd_fec_props.sv : lane FEC correction and codeword bound checks
// ============================================================================

module hsd_fec_props
  import hsd_pkg::*;
  import hsd_fec_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_half,
    input logic                             half_r,
    input logic                             dec_code,
    input data_words_t                      o_enc_word,
    input word_t                            o_enc_parity,
    input data_words_t                      i_err_word,
    input word_t                            i_err_parity,
    input logic        [NUM_DATA_LANES-1:0] i_valid,
    input logic                             i_parity_valid,
    input data_words_t                      o_word,
    input word_t                            o_parity,
    input logic                             o_coded,
    input fec_flags_t                       o_corrected,
    input fec_flags_t                       o_uncorrectable,
    input fec_lanes_t  [ FEC_CODEWORDS-1:0] o_fix_lanes
);

  localparam int unsigned FULL_N = 34;
  localparam int unsigned HALF_N = 18;
  localparam int unsigned PARITY = 16;
  localparam int unsigned DEC_STAGES = 2;

  logic clear;

  assign clear = !i_rst_n;

  // ==========================================================================
  // Codeword map
  // ==========================================================================

  typedef logic [7:0] sym_t;
  typedef sym_t [FULL_N-1:0] symbols_t;

  // Position i of codeword w: byte 2 (i % 2) + w of lane i / 2 - 1, the
  // parity lane for i below 2
  function automatic symbols_t symbols_of(input data_words_t lanes, input word_t parity,
                                          input int unsigned codeword);
    symbols_t symbols;
    for (int i = 0; i < FULL_N; i++) begin
      int unsigned index;
      index = 2 * (i % 2) + codeword;
      if (i < 2) symbols[i] = parity[8*index+:8];
      else symbols[i] = lanes[i/2-1][8*index+:8];
    end
    return symbols;
  endfunction

  function automatic fec_lanes_t lane_bit(input int unsigned position);
    return fec_lanes_t'(1) << ((position < 2) ? PARITY : position / 2 - 1);
  endfunction

  // ==========================================================================
  // Decoder input, delayed to its output
  // ==========================================================================

  logic [NUM_DATA_LANES-1:0] map_lanes;
  logic                      coded_in;

  assign map_lanes = half_r ? 16'h00FF : 16'hFFFF;
  assign coded_in  = dec_code && ((i_valid & map_lanes) == map_lanes) && i_parity_valid;

  data_words_t [DEC_STAGES-1:0] sent_word_r;
  word_t       [DEC_STAGES-1:0] sent_parity_r;
  data_words_t [DEC_STAGES-1:0] err_word_r;
  word_t       [DEC_STAGES-1:0] err_parity_r;
  logic        [DEC_STAGES-1:0] coded_r;
  logic        [DEC_STAGES-1:0] half_d_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      sent_word_r   <= '0;
      sent_parity_r <= '0;
      err_word_r    <= '0;
      err_parity_r  <= '0;
      coded_r       <= '0;
      half_d_r      <= '0;
    end else begin
      sent_word_r   <= {sent_word_r[0], o_enc_word};
      sent_parity_r <= {sent_parity_r[0], o_enc_parity};
      err_word_r    <= {err_word_r[0], i_err_word};
      err_parity_r  <= {err_parity_r[0], i_err_parity};
      coded_r       <= {coded_r[0], coded_in};
      half_d_r      <= {half_d_r[0], half_r};
    end
  end

  data_words_t sent_word;
  word_t       sent_parity;
  data_words_t rx_word;
  word_t       rx_parity;
  logic        coded;
  logic        half;

  assign sent_word   = sent_word_r[DEC_STAGES-1];
  assign sent_parity = sent_parity_r[DEC_STAGES-1];
  assign rx_word     = sent_word ^ err_word_r[DEC_STAGES-1];
  assign rx_parity   = sent_parity ^ err_parity_r[DEC_STAGES-1];
  assign coded       = coded_r[DEC_STAGES-1];
  assign half        = half_d_r[DEC_STAGES-1];

  // ==========================================================================
  // Expected outcome of each codeword
  // ==========================================================================

  // Symbol errors inside the codeword, counted up to three
  logic       [FEC_CODEWORDS-1:0][1:0] error_count;
  fec_lanes_t [FEC_CODEWORDS-1:0]      error_lane;
  fec_flags_t                          restored;
  fec_flags_t                          unchanged;
  logic                                outside_kept;

  always_comb begin
    for (int w = 0; w < FEC_CODEWORDS; w++) begin
      symbols_t sent;
      symbols_t received;
      symbols_t decoded;
      sent           = symbols_of(sent_word, sent_parity, w);
      received       = symbols_of(rx_word, rx_parity, w);
      decoded        = symbols_of(o_word, o_parity, w);
      error_count[w] = '0;
      error_lane[w]  = '0;
      restored[w]    = 1'b1;
      unchanged[w]   = 1'b1;
      for (int i = 0; i < FULL_N; i++) begin
        if (!half || i < HALF_N) begin
          if (received[i] != sent[i]) begin
            if (error_count[w] != 2'd3) error_count[w] = error_count[w] + 2'd1;
            error_lane[w] = lane_bit(i);
          end
          if (decoded[i] != sent[i]) restored[w] = 1'b0;
        end
        if (decoded[i] != received[i]) unchanged[w] = 1'b0;
      end
    end
    outside_kept = !half ||
                   (o_word[NUM_DATA_LANES-1:NUM_HALF_LANES] == rx_word[NUM_DATA_LANES-1:NUM_HALF_LANES] &&
                    o_fix_lanes[0][NUM_DATA_LANES-1:NUM_HALF_LANES] == '0 &&
                    o_fix_lanes[1][NUM_DATA_LANES-1:NUM_HALF_LANES] == '0);
  end

  // A codeword with at most one symbol error is restored, with the flags
  // and the lane of the error. Two errors are never passed as clean.
  fec_flags_t single_ok;
  fec_flags_t double_ok;
  fec_flags_t kept_ok;
  logic       pass_ok;

  always_comb begin
    for (int w = 0; w < FEC_CODEWORDS; w++) begin
      single_ok[w] = !coded || error_count[w] > 2'd1 ||
                     (restored[w] && o_corrected[w] == (error_count[w] == 2'd1) &&
                      !o_uncorrectable[w] && o_fix_lanes[w] == error_lane[w]);
      double_ok[w] = !coded || error_count[w] != 2'd2 || o_corrected[w] || o_uncorrectable[w];
      kept_ok[w] = o_corrected[w] || unchanged[w];
    end
    pass_ok = coded || (o_word == rx_word && o_parity == rx_parity && o_corrected == '0 &&
                        o_uncorrectable == '0 && o_fix_lanes == '0);
  end

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  // The error patterns at the decoder input, counted over the symbols of
  // each codeword. Proofs over every pattern, or over both codewords at
  // full width, ran past five minutes, so a correction task takes the
  // patterns of at most one error in one codeword, whose properties do not
  // depend on the other codeword. The check of double errors runs in
  // simulation only, because its proof ran past five minutes as well.
`ifdef FEC_WORD1
  localparam int unsigned WORD = 1;
`else
  localparam int unsigned WORD = 0;
`endif

  logic [FEC_CODEWORDS-1:0][FULL_N-1:0] error_now;

  always_comb begin
    for (int w = 0; w < FEC_CODEWORDS; w++) begin
      symbols_t pattern;
      pattern = symbols_of(i_err_word, i_err_parity, w);
      for (int i = 0; i < FULL_N; i++) begin
        error_now[w][i] = (pattern[i] != '0) && (!half_r || i < HALF_N);
      end
    end
  end

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always @(*) begin
    if (!started_r) assume (clear);
`ifdef FEC_HALF
    assume (i_half);
`elsif FEC_COVER
`else
    assume (!i_half);
`endif
`ifdef FEC_SINGLE
    assume ($countones(error_now[WORD]) <= 1);
`endif
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================

  always @(posedge i_clk) begin
    if (started_r && !clear) begin
`ifdef FEC_COVER
      c_single : cover (coded && !half && error_count[0] == 2'd1 && o_corrected[0]);
      c_check : cover (coded && error_count[1] == 2'd1 && o_fix_lanes[1][PARITY]);
      c_half : cover (coded && half && error_count[1] == 2'd1 && o_fix_lanes[1][NUM_HALF_LANES-1]);
      c_failed : cover (coded && error_count[0] == 2'd2 && o_uncorrectable[0]);
      c_miscorrected : cover (coded && error_count[1] == 2'd2 && o_corrected[1]);
`elsif FEC_SINGLE
      p_single : assert (single_ok[WORD]);
`else
      p_coded : assert (o_coded == coded);
      p_kept0 : assert (kept_ok[0]);
      p_kept1 : assert (kept_ok[1]);
      p_outside : assert (outside_kept);
      p_pass : assert (pass_ok);
`endif
    end
  end
`else
  // ==========================================================================
  // Properties for simulation
  // ==========================================================================

  a_coded :
  assert property (@(posedge i_clk) disable iff (clear) o_coded == coded)
  else $error("hsd_fec_props: coded flag %0b, expected %0b", o_coded, coded);
  a_single :
  assert property (@(posedge i_clk) disable iff (clear) single_ok == '1)
  else $error("hsd_fec_props: codeword with one error not restored (%b)", single_ok);
  a_double :
  assert property (@(posedge i_clk) disable iff (clear) double_ok == '1)
  else $error("hsd_fec_props: codeword with two errors passed as clean (%b)", double_ok);
  a_kept :
  assert property (@(posedge i_clk) disable iff (clear) kept_ok == '1)
  else $error("hsd_fec_props: codeword changed without a correction (%b)", kept_ok);
  a_outside :
  assert property (@(posedge i_clk) disable iff (clear) outside_kept)
  else $error("hsd_fec_props: lane outside the shortened codeword changed");
  a_pass :
  assert property (@(posedge i_clk) disable iff (clear) pass_ok)
  else $error("hsd_fec_props: cycle that was not decoded changed");
`endif

endmodule

bind hsd_fec_pair hsd_fec_props u_props (.*);
