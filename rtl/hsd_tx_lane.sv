// ============================================================================
// hsd_tx_lane.sv : transmit lane patterns, scrambling and striping
// ============================================================================

module hsd_tx_lane
  import hsd_pkg::*;
#(
    localparam int unsigned TBLOCK_IDX_W = $clog2(TBLOCK_WORDS)
) (
    input  logic                           i_clk,
    input  logic                           i_fec_clk,
    input  logic                           i_fec_rst_n,
    input  logic                           i_rst_n,
    input  tx_pattern_e                    i_pattern,
    input  logic                           i_half,
    input  lane_map_t                      i_tx_map,
    input  logic                           i_marker,
    input  logic                           i_beat_valid,
    input  logic                           i_beat_upper,
    input  beat_t                          i_beat,
    input  logic                           i_block,
    input  logic        [TBLOCK_IDX_W-1:0] i_block_word,
    input  pm_exit_t                       i_block_left,
    input  logic                           i_fec,
    input  lane_idx_t                      i_parity_lane,
    output data_words_t                    o_tx_logical,
    output word_t                          o_tx_parity,
    output phy_words_t                     o_tx_pattern_word,
    output tx_pattern_e                    o_tx_pattern
);

  // ==========================================================================
  // PRBS per physical lane
  // ==========================================================================

  lfsr_t      [NUM_PHY_LANES-1:0] prbs_r;
  phy_words_t                     prbs_word;

  always_comb begin
    for (int p = 0; p < NUM_PHY_LANES; p++) prbs_word[p] = lfsr_word(prbs_r[p]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) prbs_r[p] <= lfsr_seed(lane_idx_t'(p));
    end else begin
      for (int p = 0; p < NUM_PHY_LANES; p++) prbs_r[p] <= lfsr_next(prbs_r[p]);
    end
  end

  // ==========================================================================
  // Training blocks
  // ==========================================================================

  logic [  TBLOCK_IDX_W-1:0] tblock_word_r;
  logic [TBLOCK_COUNT_W-1:0] tblock_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pattern != PAT_TBLOCK) begin
      tblock_word_r  <= '0;
      tblock_count_r <= '0;
    end else begin
      tblock_word_r <= tblock_word_r + 1'b1;
      if (tblock_word_r == TBLOCK_IDX_W'(TBLOCK_WORDS - 1)) tblock_count_r <= tblock_count_r + 1'b1;
    end
  end

  // ==========================================================================
  // Exit blocks
  // ==========================================================================

  // Training blocks whose count field holds the blocks left before the
  // marker. Mapped lanes carry them through the logical words, and the lane
  // map puts logical lane l only on one of the physical lanes below.
  function automatic logic map_option(int unsigned logical, int unsigned physical);
    int unsigned distance;
    distance = physical - logical;
    return physical >= logical && (distance <= 2 || distance == 9 || distance == 10);
  endfunction

  // The parity lane is only ever placed on physical lane 8, 16 or 17
  function automatic logic parity_option(int unsigned physical);
    return physical == NUM_HALF_LANES || physical >= NUM_DATA_LANES;
  endfunction

  phy_words_t  block_word;
  data_words_t block_logical;
  word_t       block_parity;

  always_comb begin
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (i_block_word == '0) block_word[p] = COMMA_WORD;
      else if (i_block_word == TBLOCK_IDX_W'(1)) begin
        block_word[p] = {TBLOCK_TAG, lane_idx_t'(p), TBLOCK_COUNT_W'(i_block_left)};
      end else block_word[p] = prbs_word[p];
    end
    for (int l = 0; l < NUM_DATA_LANES; l++) begin
      block_logical[l] = '0;
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (map_option(l, p) && i_tx_map[l] == lane_idx_t'(p)) block_logical[l] = block_word[p];
      end
    end
    block_parity = '0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (parity_option(p) && i_parity_lane == lane_idx_t'(p)) block_parity = block_word[p];
    end
  end

  // ==========================================================================
  // Pattern word register
  // ==========================================================================

  phy_words_t pattern_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pattern_word_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        unique case (i_pattern)
          PAT_OFF:  pattern_word_r[p] <= '0;
          PAT_PRBS: pattern_word_r[p] <= prbs_word[p];
          PAT_FLIT: pattern_word_r[p] <= i_block ? block_word[p] : prbs_word[p];
          PAT_TBLOCK: begin
            if (tblock_word_r == '0) pattern_word_r[p] <= COMMA_WORD;
            else if (tblock_word_r == TBLOCK_IDX_W'(1)) begin
              pattern_word_r[p] <= {TBLOCK_TAG, lane_idx_t'(p), tblock_count_r};
            end else pattern_word_r[p] <= prbs_word[p];
          end
          default:  pattern_word_r[p] <= '0;
        endcase
      end
    end
  end

  // ==========================================================================
  // Scrambled flit lanes
  // ==========================================================================

  // At half width logical lanes 0 to 7 carry the beat in two cycles, lower
  // 32 bytes first, and lanes 8 to 15 stay idle with their state held.
  lfsr_t       [NUM_DATA_LANES-1:0] scramble_r;
  data_words_t                      lane_data;
  logic        [NUM_DATA_LANES-1:0] lane_on;
  logic        [NUM_DATA_LANES-1:0] lane_busy;
  data_words_t                      logical_r;
  logic                             code_r;
  word_t                            pass_r;

  always_comb begin
    for (int l = 0; l < NUM_DATA_LANES; l++) begin
      lane_on[l] = !i_half || (l < NUM_HALF_LANES);
      if (i_half) begin
        lane_busy[l] = i_beat_valid && lane_on[l];
        lane_data[l] = i_beat[(i_beat_upper?256 : 0)+32*(l%NUM_HALF_LANES)+:32];
      end else begin
        lane_busy[l] = i_beat_valid;
        lane_data[l] = i_beat[32*l+:32];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_DATA_LANES; l++) scramble_r[l] <= lfsr_seed(lane_idx_t'(l));
      logical_r <= '0;
      code_r    <= 1'b0;
      pass_r    <= '0;
    end else begin
      // FEC control, in step with the words
      code_r <= (i_pattern == PAT_FLIT) && i_beat_valid;
      if (i_pattern != PAT_FLIT) pass_r <= '0;
      else if (i_marker) pass_r <= MARKER_WORD;
      else if (i_block) pass_r <= block_parity;
      else pass_r <= '0;

      for (int l = 0; l < NUM_DATA_LANES; l++) begin
        if (i_pattern != PAT_FLIT) begin
          logical_r[l] <= '0;
        end else if (i_marker) begin
          logical_r[l]  <= lane_on[l] ? MARKER_WORD : '0;
          scramble_r[l] <= lfsr_seed(lane_idx_t'(l));
        end else if (i_block) begin
          logical_r[l] <= lane_on[l] ? block_logical[l] : '0;
        end else if (lane_busy[l]) begin
          logical_r[l]  <= lane_data[l] ^ lfsr_word(scramble_r[l]);
          scramble_r[l] <= lfsr_next(scramble_r[l]);
        end else begin
          logical_r[l] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // FEC encoder and lane delay
  // ==========================================================================

  // The encoder register is the only stage added, and every other lane output
  // is delayed beside it. Without FEC the outputs are taken before it, and
  // the stage has its own clock, which stops.
  //
  // The encoder always codes at full width. Lanes 8 to 15 are zero at half
  // width, which gives the shortened code, and the width select stays out of
  // the check tree, where it was the latest path of the unit in synthesis.
  data_words_t fec_word;
  word_t       fec_parity;
  phy_words_t  pattern_word_d_r;
  tx_pattern_e pattern_d_r;

  hsd_fec_enc u_fec_enc (
      .i_clk   (i_fec_clk),
      .i_rst_n (i_fec_rst_n),
      .i_half  (1'b0),
      .i_code  (code_r),
      .i_word  (logical_r),
      .i_pass  (pass_r),
      .o_word  (fec_word),
      .o_parity(fec_parity)
  );

  // The pattern words need no reset of their own, because the stage runs in
  // reset and takes the cleared words of the lane stage.
  always_ff @(posedge i_fec_clk) begin
    if (!i_fec_rst_n) pattern_d_r <= PAT_OFF;
    else pattern_d_r <= i_pattern;
    pattern_word_d_r <= pattern_word_r;
  end

  assign o_tx_logical      = i_fec ? fec_word : logical_r;
  assign o_tx_parity       = fec_parity;
  assign o_tx_pattern_word = i_fec ? pattern_word_d_r : pattern_word_r;
  assign o_tx_pattern      = i_fec ? pattern_d_r : i_pattern;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(i_marker && i_beat_valid))
  else $error("hsd_tx_lane: marker and beat in one cycle");
  a_block_alone :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_block |-> !i_marker && !i_beat_valid && (i_pattern == PAT_FLIT))
  else $error("hsd_tx_lane: exit block with a marker, a beat or outside flit mode");
  a_half_unused_zero :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_half |=> logical_r[NUM_DATA_LANES-1:NUM_HALF_LANES] == '0)
  else $error("hsd_tx_lane: lane above the half width not zero, which the FEC checks need");
  a_upper_half :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_beat_upper |-> i_half && i_beat_valid)
  else $error("hsd_tx_lane: upper half outside half width");
`endif

endmodule
