// ============================================================================
// hsd_rx_frame.sv : receive framing, descrambling and beat assembly
// ============================================================================

module hsd_rx_frame
  import hsd_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  data_words_t                      i_word,
    input  logic        [NUM_DATA_LANES-1:0] i_marker,
    input  logic                             i_half,
    input  logic        [NUM_DATA_LANES-1:0] i_valid,
    input  logic                             i_enable,
    input  logic                             i_active,
    input  logic                             i_idle,
    input  logic                             i_fec,
    input  word_t                            i_parity,
    input  logic                             i_parity_valid,
    input  lane_map_t                        i_map,
    input  lane_idx_t                        i_parity_lane,
    output fec_cnt_t                         o_fec_cnt,
    output logic                             o_framed,
    output logic                             o_seek,
    output logic                             o_beat_valid,
    output beat_idx_t                        o_beat_idx,
    output beat_t                            o_beat,
    output logic                             o_beat_none,
    output logic                             o_beat_some,
    output logic                             o_lost_lock,
    output logic                             o_evt_marker_miss
);

  // Data cycles per lane between markers
  localparam int unsigned FULL_WORDS = MARKER_INTERVAL * BEATS_PER_FLIT;
  localparam int unsigned HALF_WORDS = 2 * FULL_WORDS;
  localparam int unsigned POS_W = $clog2(HALF_WORDS + 1);
  localparam int unsigned MISS_LIMIT = 4;

  typedef logic [POS_W-1:0] pos_t;

  // ==========================================================================
  // Framing
  // ==========================================================================

  logic [NUM_DATA_LANES-1:0] lane_on;
  logic [               4:0] votes;
  logic                      vote;
  logic                      first_marker;
  logic                      framed_r;
  logic                      seek_r;
  logic                      idle_d_r;
  pos_t                      pos_r;
  logic                      at_count;
  logic                      at_marker;
  logic                      data_cycle;

  assign lane_on = i_half ? NUM_DATA_LANES'({NUM_HALF_LANES{1'b1}}) : '1;

  // Half of the active lanes suffice, so one bad lane cannot delay framing
  always_comb begin
    votes = '0;
    for (int l = 0; l < NUM_DATA_LANES; l++) votes = votes + 5'(i_marker[l] && lane_on[l]);
  end

  // Idle stops the flit count, and the receiver frames again on the next
  // marker flag, which the aligner raises at the marker after the exit
  // blocks. A flag while idle also frames, whichever of the two comes first.
  assign vote         = votes >= (i_half ? 5'd4 : 5'd8);
  assign at_count     = pos_r == (i_half ? pos_t'(HALF_WORDS) : pos_t'(FULL_WORDS));
  assign first_marker = (!framed_r || seek_r || i_idle) && vote;
  assign at_marker    = framed_r && !seek_r && !first_marker && at_count;
  assign data_cycle   = framed_r && !seek_r && !first_marker && !at_marker;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      framed_r <= 1'b0;
      pos_r    <= '0;
    end else if (first_marker || at_marker) begin
      framed_r <= 1'b1;
      pos_r    <= '0;
    end else if (data_cycle) begin
      pos_r <= pos_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      seek_r   <= 1'b0;
      idle_d_r <= 1'b0;
    end else begin
      idle_d_r <= i_idle;
      if (first_marker) seek_r <= 1'b0;
      else if (i_idle && !idle_d_r) seek_r <= 1'b1;
    end
  end

  assign o_framed = framed_r;
  assign o_seek   = seek_r;

  // ==========================================================================
  // Lane FEC
  // ==========================================================================

  // The framing runs on the words as they arrive, and its controls travel
  // through the decoder with them. Every cycle framed as flit data is then
  // decoded, the first after a marker included.
  typedef struct packed {
    logic      data;
    logic      reseed;
    logic      first;
    logic      upper;
    beat_idx_t idx;
  } ctrl_t;

  ctrl_t                            ctrl_in;
  ctrl_t                            ctrl;
  data_words_t                      word;
  logic        [NUM_DATA_LANES-1:0] valid;
  logic                             uncorrectable;

  assign ctrl_in = '{
          data: data_cycle,
          reseed: first_marker || at_marker,
          first: first_marker,
          upper: i_half && pos_r[0],
          idx: i_half ? pos_r[2:1] : pos_r[1:0]
      };

  hsd_rx_fec #(
      .CTRL_W($bits(ctrl_t))
  ) u_fec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fec          (i_fec),
      .i_half         (i_half),
      .i_clear        (!i_enable),
      .i_code         (data_cycle && i_enable),
      .i_ctrl         (ctrl_in),
      .i_word         (i_word),
      .i_valid        (i_valid),
      .i_parity       (i_parity),
      .i_parity_valid (i_parity_valid),
      .i_map          (i_map),
      .i_parity_lane  (i_parity_lane),
      .o_ctrl         (ctrl),
      .o_word         (word),
      .o_valid        (valid),
      .o_uncorrectable(uncorrectable),
      .o_fec_cnt      (o_fec_cnt)
  );

  // ==========================================================================
  // Descramblers
  // ==========================================================================

  lfsr_t       [NUM_DATA_LANES-1:0] descramble_r;
  data_words_t                      plain;

  always_comb begin
    for (int l = 0; l < NUM_DATA_LANES; l++) plain[l] = word[l] ^ lfsr_word(descramble_r[l]);
  end

  // The word at every marker position is dropped and the lanes reseeded,
  // whether or not it matched, so a marker bit error costs no data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_DATA_LANES; l++) descramble_r[l] <= lfsr_seed(lane_idx_t'(l));
    end else begin
      for (int l = 0; l < NUM_DATA_LANES; l++) begin
        if (ctrl.reseed) descramble_r[l] <= lfsr_seed(lane_idx_t'(l));
        else if (ctrl.data && lane_on[l]) descramble_r[l] <= lfsr_next(descramble_r[l]);
      end
    end
  end

  // ==========================================================================
  // Beat assembly
  // ==========================================================================

  data_words_t plain_r;
  logic        plain_valid_r;
  logic        plain_upper_r;
  beat_idx_t   plain_idx_r;
  logic        plain_none_r;
  logic        plain_some_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      plain_valid_r <= 1'b0;
      plain_upper_r <= 1'b0;
      plain_idx_r   <= '0;
    end else begin
      plain_valid_r <= ctrl.data;
      plain_upper_r <= ctrl.upper;
      plain_idx_r   <= ctrl.idx;
    end
  end

  // RX valid of the lanes of the map: none valid, or some invalid. An
  // uncorrectable codeword marks the cycle as an invalid word does.
  always_ff @(posedge i_clk) begin
    if (ctrl.data) begin
      plain_r      <= plain;
      plain_none_r <= (valid & lane_on) == '0;
      plain_some_r <= ((~valid & lane_on) != '0) || uncorrectable;
    end
  end

  // At half width the lower 32 bytes wait for the upper ones
  logic      [BEAT_W/2-1:0] lower_r;
  logic                     lower_none_r;
  logic                     lower_some_r;
  beat_t                    beat_r;
  logic                     beat_none_r;
  logic                     beat_some_r;
  logic                     beat_valid_r;
  beat_idx_t                beat_idx_r;

  always_ff @(posedge i_clk) begin
    if (plain_valid_r && i_half && !plain_upper_r) begin
      lower_r      <= plain_r[NUM_HALF_LANES-1:0];
      lower_none_r <= plain_none_r;
      lower_some_r <= plain_some_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (plain_valid_r && !i_half) begin
      beat_r      <= plain_r;
      beat_none_r <= plain_none_r;
      beat_some_r <= plain_some_r;
    end else if (plain_valid_r && plain_upper_r) begin
      beat_r      <= {plain_r[NUM_HALF_LANES-1:0], lower_r};
      beat_none_r <= plain_none_r && lower_none_r;
      beat_some_r <= plain_some_r || lower_some_r;
    end
  end

  // A new framing drops the beat still in the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      beat_valid_r <= 1'b0;
      beat_idx_r   <= '0;
    end else begin
      beat_valid_r <= plain_valid_r && (!i_half || plain_upper_r) && !ctrl.first;
      beat_idx_r   <= plain_idx_r;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat_idx   = beat_idx_r;
  assign o_beat       = beat_r;
  assign o_beat_none  = beat_none_r;
  assign o_beat_some  = beat_some_r;

  // ==========================================================================
  // Marker checks
  // ==========================================================================

  logic [NUM_DATA_LANES-1:0][2:0] miss_r;
  logic                           lost_lock_r;
  logic                           miss_evt_r;
  logic [NUM_DATA_LANES-1:0]      lane_miss;

  assign lane_miss = lane_on & ~i_marker;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      miss_r      <= '0;
      lost_lock_r <= 1'b0;
      miss_evt_r  <= 1'b0;
    end else begin
      miss_evt_r <= at_marker && i_active && (lane_miss != '0);
      if (at_marker && i_active) begin
        for (int l = 0; l < NUM_DATA_LANES; l++) begin
          if (!lane_miss[l]) miss_r[l] <= '0;
          else if (miss_r[l] != 3'(MISS_LIMIT)) miss_r[l] <= miss_r[l] + 1'b1;
          if (lane_miss[l] && miss_r[l] == 3'(MISS_LIMIT - 1)) lost_lock_r <= 1'b1;
        end
      end
    end
  end

  assign o_lost_lock       = lost_lock_r;
  assign o_evt_marker_miss = miss_evt_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pos_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(pos_r) <= HALF_WORDS)
  else $error("hsd_rx_frame: position out of range");
  beat_idx_t beat_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || ctrl.first) beat_expect_r <= '0;
    else if (o_beat_valid) beat_expect_r <= o_beat_idx + 1'b1;
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || !i_enable)
    o_beat_valid |-> (o_beat_idx == beat_expect_r))
  else $error("hsd_rx_frame: beats out of order");
  a_first_beat :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || !i_enable) $rose(
      framed_r
  ) |-> (pos_r == '0))
  else $error("hsd_rx_frame: framing without a flit start");
`endif

endmodule
