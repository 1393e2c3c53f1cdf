// ============================================================================
// hsd_tx.sv : flit packer, finisher and transmit lanes
// ============================================================================

module hsd_tx
  import hsd_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic         [              2:0][3:0] i_wrr_weight,
    input  tx_pattern_e                           i_pattern,
    input  logic                                  i_half,
    input  logic                                  i_link_clear,
    input  logic         [NUM_PROTOCOLS-1:0]      i_egr_valid,
    input  logic         [NUM_PROTOCOLS-1:0]      i_egr_more,
    input  logic         [NUM_PROTOCOLS-1:0][2:0] i_egr_count,
    input  chunk_t       [NUM_PROTOCOLS-1:0]      i_egr_slots,
    output logic         [NUM_PROTOCOLS-1:0]      o_egr_take,
    output logic                                  o_egr_short,
    input  replay_mode_e                          i_rp_mode,
    input  seq_t                                  i_rp_seq,
    input  beat_t                                 i_rp_beat,
    input  flit_tags_t                            i_rp_tags,
    output logic                                  o_beat_pre,
    output beat_idx_t                             o_beat_pre_idx,
    output logic                                  o_new_beat_valid,
    output beat_idx_t                             o_new_beat_idx,
    output beat_t                                 o_new_beat,
    output logic                                  o_new_flit_end,
    output logic                                  o_new_flit_data,
    output flit_tags_t                            o_new_flit_tags,
    input  logic                                  i_ack_valid,
    input  seq_t                                  i_ack_seq,
    input  logic                                  i_nak_req,
    output logic                                  o_nak_sent,
    input  cred_field_t                           i_cred_field,
    output logic                                  o_cred_field_taken,
    output logic                                  o_hdr_sent,
    output data_words_t                           o_tx_logical,
    output word_t                                 o_tx_parity,
    output phy_words_t                            o_tx_pattern_word,
    output tx_pattern_e                           o_tx_pattern,
    input  logic                                  i_nak_sel,
    input  logic                                  i_link_active,
    input  lane_map_t                             i_tx_map,
    input  logic                                  i_fec,
    input  lane_idx_t                             i_parity_lane,
    input  logic                                  i_pm_idle_req,
    input  logic                                  i_pm_exit_req,
    input  pm_exit_t                              i_pm_exit_blocks,
    output logic                                  o_pm_idle_start,
    output logic                                  o_pm_exit_done,
    output phy_mask_t                             o_phy_tx_elec_idle,
    input  logic                                  i_hold,
    output logic                                  o_pm_flit_busy,
    input  logic                                  i_test_enable
);

  localparam int unsigned CHUNK3_W = 8 * HDR_BYTE;
  localparam int unsigned MARK_CNT_W = $clog2(MARKER_INTERVAL);
  localparam int unsigned BLOCK_IDX_W = $clog2(TBLOCK_WORDS);
  localparam int unsigned EXIT_CNT_W = PM_EXIT_W + BLOCK_IDX_W;
  localparam int unsigned ENTRY_W = $clog2(PM_IDLE_FLITS + 1);
  localparam beat_idx_t LAST_BEAT = beat_idx_t'(BEATS_PER_FLIT - 1);

  // Role of a cycle on the lanes
  typedef enum logic [2:0] {
    ROLE_IDLE   = 3'd0,
    ROLE_MARKER = 3'd1,
    ROLE_BEAT   = 3'd2,
    ROLE_UPPER  = 3'd3,
    ROLE_SLEEP  = 3'd4,
    ROLE_BLOCK  = 3'd5
  } role_e;

  // Exit words left, blocks left in the upper bits
  typedef logic [EXIT_CNT_W-1:0] exit_cnt_t;

  // ==========================================================================
  // Idle requests
  // ==========================================================================

  // Idle ends as soon as the link leaves the active state. Sleep and block
  // roles still in the later stages then do nothing, because the lane clock
  // runs and no block is sent while the link is down, which lasts far longer
  // than the three stages.
  logic     idle_cancel;
  logic     idle_accept;
  logic     exit_accept;
  pm_exit_t exit_blocks;

  role_e    pre_role_r;

  assign idle_cancel = !i_link_active;
  assign idle_accept = i_pm_idle_req && i_link_active;
  assign exit_accept = i_pm_exit_req && i_link_active && (pre_role_r == ROLE_SLEEP);
  assign exit_blocks = (i_pm_exit_blocks < PM_EXIT_W'(PM_EXIT_MIN)) ?
      PM_EXIT_W'(PM_EXIT_MIN) : i_pm_exit_blocks;

  // ==========================================================================
  // Beat schedule
  // ==========================================================================

  // The schedule runs one cycle ahead of the beat cycles so that hsd_replay
  // can read its RAM on o_beat_pre. A flit once started always finishes,
  // because its chunks have already left the egress queues.
  beat_idx_t                  pre_idx_r;
  logic      [MARK_CNT_W-1:0] flit_count_r;
  exit_cnt_t                  exit_count_r;
  role_e                      pre_role_nxt;
  beat_idx_t                  pre_idx_nxt;
  logic      [MARK_CNT_W-1:0] flit_count_nxt;
  exit_cnt_t                  exit_count_nxt;
  logic                       flit_mode;
  logic                       flit_last_idle_r;

  assign flit_mode = (i_pattern == PAT_FLIT);

  always_comb begin
    pre_role_nxt   = pre_role_r;
    pre_idx_nxt    = pre_idx_r;
    flit_count_nxt = flit_count_r;
    exit_count_nxt = exit_count_r;
    unique case (pre_role_r)
      ROLE_IDLE: begin
        flit_count_nxt = '0;
        pre_idx_nxt    = '0;
        if (flit_mode) pre_role_nxt = ROLE_MARKER;
      end
      ROLE_MARKER: begin
        pre_idx_nxt  = '0;
        pre_role_nxt = flit_mode ? ROLE_BEAT : ROLE_IDLE;
      end
      ROLE_SLEEP: begin
        if (idle_cancel) begin
          pre_role_nxt = ROLE_IDLE;
        end else if (exit_accept) begin
          pre_role_nxt   = ROLE_BLOCK;
          exit_count_nxt = {exit_blocks - 1'b1, {BLOCK_IDX_W{1'b1}}};
        end
      end
      ROLE_BLOCK: begin
        exit_count_nxt = exit_count_r - 1'b1;
        if (idle_cancel) begin
          pre_role_nxt = ROLE_IDLE;
        end else if (exit_count_r == '0) begin
          pre_role_nxt   = ROLE_MARKER;
          flit_count_nxt = '0;
        end
      end
      default: begin
        if (pre_role_r == ROLE_BEAT && i_half) begin
          pre_role_nxt = ROLE_UPPER;
        end else if (pre_idx_r != LAST_BEAT) begin
          pre_role_nxt = ROLE_BEAT;
          pre_idx_nxt  = pre_idx_r + 1'b1;
        end else begin
          flit_count_nxt = flit_count_r + 1'b1;
          pre_idx_nxt    = '0;
          if (!flit_mode) pre_role_nxt = ROLE_IDLE;
          else if (flit_last_idle_r && !idle_cancel) pre_role_nxt = ROLE_SLEEP;
          else if (flit_count_r == '1) pre_role_nxt = ROLE_MARKER;
          else pre_role_nxt = ROLE_BEAT;
        end
      end
    endcase
  end

  // Beat cycle and the two stages behind it
  role_e     role_r;
  beat_idx_t idx_r;
  role_e     role_d1_r;
  beat_idx_t idx_d1_r;
  role_e     role_d2_r;
  exit_cnt_t exit_cnt_r;
  exit_cnt_t exit_cnt_d1_r;
  exit_cnt_t exit_cnt_d2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      pre_role_r    <= ROLE_IDLE;
      pre_idx_r     <= '0;
      flit_count_r  <= '0;
      exit_count_r  <= '0;
      role_r        <= ROLE_IDLE;
      idx_r         <= '0;
      role_d1_r     <= ROLE_IDLE;
      idx_d1_r      <= '0;
      role_d2_r     <= ROLE_IDLE;
      exit_cnt_r    <= '0;
      exit_cnt_d1_r <= '0;
      exit_cnt_d2_r <= '0;
    end else begin
      pre_role_r    <= pre_role_nxt;
      pre_idx_r     <= pre_idx_nxt;
      flit_count_r  <= flit_count_nxt;
      exit_count_r  <= exit_count_nxt;
      role_r        <= pre_role_r;
      idx_r         <= pre_idx_r;
      role_d1_r     <= role_r;
      idx_d1_r      <= idx_r;
      role_d2_r     <= role_d1_r;
      exit_cnt_r    <= exit_count_r;
      exit_cnt_d1_r <= exit_cnt_r;
      exit_cnt_d2_r <= exit_cnt_d1_r;
    end
  end

  assign o_beat_pre     = (pre_role_r == ROLE_BEAT);
  assign o_beat_pre_idx = pre_idx_r;

  logic beat_cycle;
  logic last_beat;
  logic flit_start;

  assign beat_cycle = (role_r == ROLE_BEAT);
  assign last_beat  = beat_cycle && (idx_r == LAST_BEAT);
  assign flit_start = o_beat_pre && (pre_idx_r == '0);

  // ==========================================================================
  // IDLE flits and exit
  // ==========================================================================

  // The two flits that start after the entry decision are IDLE flits
  logic [ENTRY_W-1:0] entry_left_r;
  logic               idle_start;
  logic               flit_idle_r;
  logic               exit_pending_r;
  logic               exit_done_r;

  assign idle_start = flit_start && (entry_left_r != '0) && i_link_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      entry_left_r     <= '0;
      flit_idle_r      <= 1'b0;
      flit_last_idle_r <= 1'b0;
      exit_pending_r   <= 1'b0;
      exit_done_r      <= 1'b0;
    end else begin
      if (idle_cancel) entry_left_r <= '0;
      else if (idle_accept) entry_left_r <= ENTRY_W'(PM_IDLE_FLITS);
      else if (idle_start) entry_left_r <= entry_left_r - 1'b1;

      if (flit_start) begin
        flit_idle_r      <= idle_start;
        flit_last_idle_r <= idle_start && (entry_left_r == ENTRY_W'(1));
      end

      if (idle_cancel || exit_done_r) exit_pending_r <= 1'b0;
      else if (exit_accept) exit_pending_r <= 1'b1;

      exit_done_r <= exit_pending_r && !idle_cancel && (pre_role_r == ROLE_MARKER)
          && (pre_role_nxt == ROLE_BEAT);
    end
  end

  assign o_pm_exit_done = exit_done_r;

  // ==========================================================================
  // Flit source
  // ==========================================================================

  replay_mode_e mode_r;
  seq_t         seq_r;
  replay_mode_e start_mode;
  replay_mode_e pre_mode;

  assign start_mode = idle_start ? RP_NULL : i_rp_mode;
  assign pre_mode   = (pre_idx_r == '0) ? start_mode : mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      mode_r <= RP_NULL;
      seq_r  <= '0;
    end else if (flit_start) begin
      mode_r <= start_mode;
      seq_r  <= i_rp_seq;
    end
  end

  // ==========================================================================
  // Chunk arbiter
  // ==========================================================================

  // A port taken in this cycle is ready for the next beat only when it
  // promises another chunk.
  logic [NUM_PROTOCOLS-1:0] arb_ready;
  logic [NUM_PROTOCOLS-1:0] grant;
  logic                     arb_decide;

  // No chunk is taken from the cycle after the entry decision until both
  // IDLE flits have started. A new flit already under way then goes out as
  // a null flit, and a chunk that became ready stays queued as an exit cause.
  logic                     take_block;

  assign take_block = idle_accept || (entry_left_r != '0);
  assign arb_ready  = i_egr_valid & ~(o_egr_take & ~i_egr_more);
  assign arb_decide = o_beat_pre && (pre_mode == RP_NEW) && !take_block;

  hsd_tx_arb u_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_link_clear),
      .i_weight(i_wrr_weight),
      .i_decide(arb_decide),
      .i_ready (arb_ready),
      .o_grant (grant)
  );

  assign o_egr_take  = beat_cycle ? grant : '0;
  assign o_egr_short = last_beat && (grant != '0);

  // ==========================================================================
  // Beat packing
  // ==========================================================================

  chunk_t           new_chunk;
  chunk_tag_e       new_tag;
  beat_t            new_beat;

  logic       [1:0] grant_idx;

  always_comb begin
    new_chunk = '0;
    grant_idx = '0;
    new_tag   = TAG_NONE;
    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      if (grant[p]) begin
        new_chunk = i_egr_slots[p];
        new_tag   = chunk_tag_e'(p + 1);
        grant_idx = 2'(p);
      end
    end
    new_beat = new_chunk;
    if (idx_r == LAST_BEAT) new_beat[BEAT_W-1:CHUNK3_W] = '0;
  end

  // Tags of chunks 0 to 2 wait here for the header
  flit_tags_t new_tags_r;
  flit_tags_t new_tags;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      new_tags_r <= {BEATS_PER_FLIT{TAG_NONE}};
    end else if (beat_cycle) begin
      new_tags_r[idx_r] <= new_tag;
    end
  end

  always_comb begin
    new_tags            = new_tags_r;
    new_tags[LAST_BEAT] = new_tag;
  end

  assign o_new_beat_valid = beat_cycle && (mode_r == RP_NEW);
  assign o_new_beat_idx   = idx_r;
  assign o_new_beat       = new_beat;
  assign o_new_flit_end   = o_new_beat_valid && (idx_r == LAST_BEAT);
  assign o_new_flit_data  = (new_tags != {BEATS_PER_FLIT{TAG_NONE}});
  assign o_new_flit_tags  = new_tags;

  // A new flit with a chunk is busy for the idle unit until hsd_replay counts
  // it, which o_pm_unacked shows in the cycle after beat 3.
  logic flit_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      flit_busy_r <= 1'b0;
    end else if (last_beat) begin
      flit_busy_r <= 1'b0;
    end else if (o_egr_take != '0) begin
      flit_busy_r <= 1'b1;
    end
  end

  assign o_pm_flit_busy = flit_busy_r;

  // ==========================================================================
  // Header and credit field
  // ==========================================================================

  // The ack, NAK and credit field of both IDLE flits are taken at the entry
  // decision and count as sent there.
  flit_hdr_t   live_hdr;
  flit_hdr_t   decision_hdr;
  flit_hdr_t   idle_hdr_r;
  cred_field_t idle_cred_r;
  flit_hdr_t   hdr;
  cred_field_t cred;
  logic        hdr_taken;
  beat_t       src_beat;

  always_comb begin
    live_hdr           = '0;
    live_hdr.ack_valid = i_ack_valid;
    live_hdr.ack       = i_ack_valid ? i_ack_seq : '0;
    live_hdr.nak       = i_nak_req;
    live_hdr.sel       = i_nak_req && i_nak_sel;
    live_hdr.hold      = i_hold;
  end

  // The IDLE flits carry HOLD clear, even when it rose after the decision
  always_comb begin
    decision_hdr      = live_hdr;
    decision_hdr.hold = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (idle_accept) begin
      idle_hdr_r  <= decision_hdr;
      idle_cred_r <= i_cred_field;
    end
  end

  always_comb begin
    hdr  = flit_idle_r ? idle_hdr_r : live_hdr;
    cred = flit_idle_r ? idle_cred_r : i_cred_field;
    unique case (mode_r)
      RP_NEW: begin
        hdr.is_data = o_new_flit_data;
        hdr.tags    = new_tags;
      end
      RP_REPLAY: begin
        hdr.is_data = 1'b1;
        hdr.tags    = i_rp_tags;
      end
      default: begin
        hdr.is_data = 1'b0;
        hdr.tags    = {BEATS_PER_FLIT{TAG_NONE}};
      end
    endcase
    hdr.idle = flit_idle_r;
    hdr.seq  = seq_r;

    unique case (mode_r)
      RP_NEW:    src_beat = new_beat;
      RP_REPLAY: src_beat = i_rp_beat;
      default:   src_beat = '0;
    endcase
    if (idx_r == LAST_BEAT) begin
      src_beat[BEAT_W-1:CHUNK3_W] = '0;
      src_beat[8*HDR_BYTE+:32] = hdr;
      src_beat[8*CRED_BYTE+:32] = cred;
    end
  end

  assign hdr_taken          = (last_beat && !flit_idle_r) || idle_accept;
  assign o_hdr_sent         = hdr_taken;
  assign o_cred_field_taken = hdr_taken;
  assign o_nak_sent         = hdr_taken && i_nak_req;

  // ==========================================================================
  // Lane clock
  // ==========================================================================

  // The finisher and lane stage stop from the second cycle of a sleep role
  // on. The first one still runs, so that one pad word follows the last IDLE
  // flit on every lane. The partner's aligner builds a word from two received
  // words, and without the pad the last flit word would straddle an undriven
  // one. Electrical idle covers exactly the repeats of the pad on
  // o_phy_tx_word, one register behind the lane stage in the lane map.
  logic lane_clk;
  logic lane_enable;
  logic fec_clk;
  logic fec_enable;
  logic fec_rst_n_r;
  logic fec_r;
  logic sleep_d_r;
  logic sleep_d2_r;
  logic lane_sleep_r;
  logic lane_sleep_d_r;
  logic elec_idle_r;
  logic idle_start_r;

  assign lane_enable = !i_rst_n || i_link_clear || idle_cancel || (role_d2_r != ROLE_SLEEP) ||
                       !sleep_d_r;

  hsd_clk_gate u_lane_gate (
      .i_clk        (i_clk),
      .i_enable     (lane_enable),
      .i_test_enable(i_test_enable),
      .o_clk        (lane_clk)
  );

  // The FEC stage behind the lane registers runs for one cycle more, so that
  // the pad reaches its outputs, and electrical idle follows one cycle later.
  // The stage stops while FEC is off, but runs in reset to clear. i_fec is
  // registered first, so that no input reaches the lane outputs through the
  // bypass multiplexers.
  //
  // The stage is reset from a register one cycle behind i_rst_n, which keeps
  // its 550 registers off the tree of the reset input. That input had the
  // latest path of the unit in synthesis.
  always_ff @(posedge i_clk) fec_rst_n_r <= i_rst_n;

  assign fec_enable = !fec_rst_n_r || (fec_r && (lane_enable || !sleep_d2_r));

  hsd_clk_gate u_fec_gate (
      .i_clk        (i_clk),
      .i_enable     (fec_enable),
      .i_test_enable(i_test_enable),
      .o_clk        (fec_clk)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fec_r          <= 1'b0;
      sleep_d_r      <= 1'b0;
      sleep_d2_r     <= 1'b0;
      lane_sleep_r   <= 1'b0;
      lane_sleep_d_r <= 1'b0;
      elec_idle_r    <= 1'b0;
      idle_start_r   <= 1'b0;
    end else begin
      fec_r          <= i_fec;
      sleep_d_r      <= (role_d2_r == ROLE_SLEEP);
      sleep_d2_r     <= sleep_d_r;
      lane_sleep_r   <= !lane_enable;
      lane_sleep_d_r <= lane_sleep_r;
      elec_idle_r    <= fec_r ? lane_sleep_d_r : lane_sleep_r;
      idle_start_r   <= (fec_r ? lane_sleep_d_r : lane_sleep_r) && !elec_idle_r;
    end
  end

  assign o_phy_tx_elec_idle = {NUM_PHY_LANES{elec_idle_r}};
  assign o_pm_idle_start    = idle_start_r;

  // ==========================================================================
  // Finisher
  // ==========================================================================

  // Stage 1 holds the beat while its CRC step runs, stage 2 while the lane
  // stage inserts the CRCs into beat 3.
  beat_t     s1_beat_r;
  beat_t     s2_beat_r;
  beat_idx_t s2_idx_r;
  crc_t      crc_acc_r;
  crc_t      crc0_r;
  crc_t      crc1_r;
  crc_t      crc_full;
  crc_t      crc_tail;
  crc_t      crc_start;

  always_ff @(posedge lane_clk) begin
    if (beat_cycle) s1_beat_r <= src_beat;
  end

  // Beats 0 and 2 start from the initial value
  assign crc_start = idx_d1_r[0] ? crc_acc_r : CRC32_INIT;

  hsd_tx_crc #(
      .NBYTES(BEAT_BYTES)
  ) u_crc_full (
      .i_crc (crc_start),
      .i_data(s1_beat_r),
      .o_crc (crc_full)
  );

  hsd_tx_crc #(
      .NBYTES(CRC0_BYTE)
  ) u_crc_tail (
      .i_crc (crc_acc_r),
      .i_data(s1_beat_r[8*CRC0_BYTE-1:0]),
      .o_crc (crc_tail)
  );

  always_ff @(posedge lane_clk) begin
    if (!i_rst_n) begin
      crc_acc_r <= '0;
      crc0_r    <= '0;
      crc1_r    <= '0;
      s2_idx_r  <= '0;
    end else if (role_d1_r == ROLE_BEAT) begin
      s2_idx_r <= idx_d1_r;
      unique case (idx_d1_r)
        2'd0:    crc_acc_r <= crc_full;
        2'd1:    crc0_r    <= crc_full;
        2'd2:    crc_acc_r <= crc_full;
        default: crc1_r    <= crc_tail;
      endcase
    end
  end

  always_ff @(posedge lane_clk) begin
    if (role_d1_r == ROLE_BEAT) s2_beat_r <= s1_beat_r;
  end

  beat_t out_beat;

  always_comb begin
    out_beat = s2_beat_r;
    if (s2_idx_r == LAST_BEAT) begin
      out_beat[8*CRC0_BYTE+:32] = ~crc0_r;
      out_beat[8*CRC1_BYTE+:32] = ~crc1_r;
    end
  end

  // ==========================================================================
  // Lane stage
  // ==========================================================================

  hsd_tx_lane u_lane (
      .i_clk            (lane_clk),
      .i_fec_clk        (fec_clk),
      .i_fec_rst_n      (fec_rst_n_r),
      .i_rst_n          (i_rst_n),
      .i_pattern        (i_pattern),
      .i_half           (i_half),
      .i_tx_map         (i_tx_map),
      .i_marker         (role_d2_r == ROLE_MARKER),
      .i_beat_valid     (role_d2_r == ROLE_BEAT || role_d2_r == ROLE_UPPER),
      .i_beat_upper     (role_d2_r == ROLE_UPPER),
      .i_beat           (out_beat),
      .i_block          (role_d2_r == ROLE_BLOCK && !idle_cancel),
      .i_block_word     (~exit_cnt_d2_r[BLOCK_IDX_W-1:0]),
      .i_block_left     (exit_cnt_d2_r[EXIT_CNT_W-1:BLOCK_IDX_W]),
      .i_fec            (fec_r),
      .i_parity_lane    (i_parity_lane),
      .o_tx_logical     (o_tx_logical),
      .o_tx_parity      (o_tx_parity),
      .o_tx_pattern_word(o_tx_pattern_word),
      .o_tx_pattern     (o_tx_pattern)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_last_idle_flit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) flit_last_idle_r |-> flit_idle_r)
  else $error("hsd_tx: last IDLE flit flag on a flit that is not an IDLE flit");
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) (o_egr_take & ~i_egr_valid) == '0)
  else $error("hsd_tx: chunk taken from an empty port");
  a_take_onehot :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(o_egr_take))
  else $error("hsd_tx: more than one port taken");
  a_take_new :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (o_egr_take != '0) |-> (mode_r == RP_NEW))
  else $error("hsd_tx: chunk taken outside a new flit");
  a_pre_beat :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_rst_n && !i_link_clear && o_beat_pre |=> beat_cycle)
  else $error("hsd_tx: beat pre without a beat");
  a_flit_whole :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_rst_n && !i_link_clear && beat_cycle && (idx_r != LAST_BEAT)
      |=> (role_r == ROLE_UPPER) || (beat_cycle && idx_r == $past(
      idx_r
  ) + 2'd1))
  else $error("hsd_tx: flit cut short");
  a_take_count :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (o_egr_take != '0) |-> (i_egr_count[grant_idx] != 3'd0))
  else $error("hsd_tx: port taken with no slots");
  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_beat_pre && (pre_idx_r == '0) |-> (i_rp_mode inside {RP_NULL, RP_NEW, RP_REPLAY}))
  else $error("hsd_tx: illegal replay mode");
  a_marker_after_flit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (role_r == ROLE_MARKER) |-> (role_d1_r != ROLE_BEAT || idx_d1_r == LAST_BEAT))
  else $error("hsd_tx: marker inside a flit");
  a_active_flit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_link_active |-> flit_mode)
  else $error("hsd_tx: link active outside flit mode");
  a_down_held :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $fell(
      i_link_active
  ) |=> !i_link_active [* 3])
  else $error("hsd_tx: link back in the active state within three cycles");
  a_idle_req_ready :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    idle_accept |-> (entry_left_r == '0) && !exit_pending_r
      && (pre_role_r != ROLE_SLEEP) && (pre_role_r != ROLE_BLOCK))
  else $error("hsd_tx: idle request during entry, idle or exit");
  a_exit_req_asleep :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_pm_exit_req && i_link_active |-> (pre_role_r == ROLE_SLEEP) && elec_idle_r)
  else $error("hsd_tx: exit request outside idle");
  a_idle_not_replay :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    idle_start |-> (i_rp_mode != RP_REPLAY))
  else $error("hsd_tx: IDLE flit in place of a replayed flit");
  a_no_take_entry :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (entry_left_r != '0) |-> (o_egr_take == '0))
  else $error("hsd_tx: chunk taken between the entry decision and the IDLE flits");
  a_busy_new :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    flit_busy_r |-> (mode_r == RP_NEW) && (role_r inside {ROLE_BEAT, ROLE_UPPER}))
  else $error("hsd_tx: flit busy outside a new flit");
  a_idle_no_hold :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    last_beat && flit_idle_r |-> !hdr.hold)
  else $error("hsd_tx: IDLE flit with HOLD set");
  a_finisher_clocked :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    beat_cycle || (role_d1_r == ROLE_BEAT) |-> lane_enable)
  else $error("hsd_tx: lane clock stopped under a flit");
`endif

endmodule
