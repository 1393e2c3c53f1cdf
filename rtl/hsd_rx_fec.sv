// ============================================================================
// hsd_rx_fec.sv : receive lane FEC decoder, bypass and counts
// ============================================================================

module hsd_rx_fec
  import hsd_pkg::*;
  import hsd_fec_pkg::*;
#(
    parameter int unsigned CTRL_W = 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_fec,
    input  logic                             i_half,
    input  logic                             i_clear,
    input  logic                             i_code,
    input  logic        [        CTRL_W-1:0] i_ctrl,
    input  data_words_t                      i_word,
    input  logic        [NUM_DATA_LANES-1:0] i_valid,
    input  word_t                            i_parity,
    input  logic                             i_parity_valid,
    input  lane_map_t                        i_map,
    input  lane_idx_t                        i_parity_lane,
    output logic        [        CTRL_W-1:0] o_ctrl,
    output data_words_t                      o_word,
    output logic        [NUM_DATA_LANES-1:0] o_valid,
    output logic                             o_uncorrectable,
    output fec_cnt_t                         o_fec_cnt
);

  // ==========================================================================
  // Decoder
  // ==========================================================================

  data_words_t                      dec_word;
  logic        [NUM_DATA_LANES-1:0] dec_valid;
  logic        [NUM_DATA_LANES-1:0] dec_marker;
  word_t                            dec_parity;
  logic                             dec_coded;
  fec_flags_t                       dec_corrected;
  fec_flags_t                       dec_uncorrectable;
  fec_lanes_t  [ FEC_CODEWORDS-1:0] dec_fix_lanes;

  hsd_fec_dec u_dec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_half         (i_half),
      .i_code         (i_fec && i_code),
      .i_word         (i_word),
      .i_valid        (i_valid),
      .i_marker       ('0),
      .i_parity       (i_parity),
      .i_parity_valid (i_parity_valid),
      .o_word         (dec_word),
      .o_valid        (dec_valid),
      .o_marker       (dec_marker),
      .o_parity       (dec_parity),
      .o_coded        (dec_coded),
      .o_corrected    (dec_corrected),
      .o_uncorrectable(dec_uncorrectable),
      .o_fix_lanes    (dec_fix_lanes)
  );

  logic unused_dec;

  assign unused_dec = ^{dec_marker, dec_parity, dec_coded};

  // ==========================================================================
  // Framing controls, delayed with the words
  // ==========================================================================

  // A clear empties the delay as it empties the framing, so no cycle framed
  // before a disable reaches the beats after it.
  logic [CTRL_W-1:0] ctrl_1_r;
  logic [CTRL_W-1:0] ctrl_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ctrl_1_r <= '0;
      ctrl_2_r <= '0;
    end else begin
      ctrl_1_r <= i_ctrl;
      ctrl_2_r <= ctrl_1_r;
    end
  end

  // ==========================================================================
  // Bypass
  // ==========================================================================

  // i_fec changes only while the framing is disabled, so the select never
  // switches with a flit in the delay.
  assign o_ctrl          = i_fec ? ctrl_2_r : i_ctrl;
  assign o_word          = i_fec ? dec_word : i_word;
  assign o_valid         = i_fec ? dec_valid : i_valid;
  assign o_uncorrectable = i_fec && (dec_uncorrectable != '0);

  // ==========================================================================
  // Counts per physical lane
  // ==========================================================================

  fec_cnt_t cnt;
  fec_cnt_t cnt_r;

  always_comb begin
    cnt               = '0;
    cnt.corrected     = 2'(dec_corrected[0]) + 2'(dec_corrected[1]);
    cnt.uncorrectable = 2'(dec_uncorrectable[0]) + 2'(dec_uncorrectable[1]);
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      for (int w = 0; w < FEC_CODEWORDS; w++) begin
        logic hit;
        hit = dec_fix_lanes[w][PARITY_LANE_BIT] && (i_parity_lane == lane_idx_t'(p));
        for (int l = 0; l < NUM_DATA_LANES; l++) begin
          hit = hit || (dec_fix_lanes[w][l] && (i_map[l] == lane_idx_t'(p)));
        end
        cnt.lane[p] = cnt.lane[p] + 2'(hit);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cnt_r <= '0;
    else cnt_r <= i_fec ? cnt : '0;
  end

  assign o_fec_cnt = cnt_r;

endmodule
