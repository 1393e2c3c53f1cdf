// ============================================================================
// hsd_rx.sv : flit receiver, CRC check and receive rules
// ============================================================================

module hsd_rx
  import hsd_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  data_words_t                      i_word,
    input  logic        [NUM_DATA_LANES-1:0] i_marker,
    input  logic                             i_half,
    input  ltsm_state_e                      i_state,
    input  logic                             i_link_clear,
    input  logic        [               9:0] i_nak_timeout,
    input  logic        [               3:0] i_burst_count,
    input  logic        [               7:0] i_burst_window,
    output logic                             o_chunk_valid,
    output chunk_tag_e                       o_chunk_tag,
    output logic                             o_chunk_short,
    output chunk_t                           o_chunk,
    output logic                             o_hdr_valid,
    output logic                             o_hdr_ack_valid,
    output seq_t                             o_hdr_ack,
    output logic                             o_hdr_nak,
    output logic                             o_cred_valid,
    output cred_field_t                      o_cred_field,
    output logic                             o_ack_valid,
    output seq_t                             o_ack_seq,
    output logic                             o_nak_req,
    input  logic                             i_nak_sent,
    output logic                             o_framed,
    output logic                             o_lost_lock,
    output logic                             o_crc_burst,
    output logic                             o_evt_crc_err,
    output logic                             o_evt_proto_err,
    output logic                             o_evt_marker_miss,
    input  logic                             i_sel_mode,
    output logic                             o_nak_sel,
    output logic                             o_hdr_sel,
    output logic                             o_release_busy,
    output logic                             o_evt_sel_nak_sent,
    output logic                             o_evt_fallback,
    input  logic        [NUM_DATA_LANES-1:0] i_valid,
    input  logic                             i_pm_idle,
    output logic                             o_idle_flit,
    output logic                             o_ack_owed,
    input  logic                             i_hdr_sent,
    output logic                             o_partner_hold,
    input  logic                             i_fec,
    input  word_t                            i_parity,
    input  logic                             i_parity_valid,
    input  lane_map_t                        i_map,
    input  lane_idx_t                        i_parity_lane,
    output fec_cnt_t                         o_fec_cnt
);

  localparam int unsigned CHUNK3_W = 8 * HDR_BYTE;
  localparam int unsigned BURST_HIST = 16;
  localparam beat_idx_t LAST_BEAT = beat_idx_t'(BEATS_PER_FLIT - 1);

  logic active;
  logic frame_enable;

  assign active       = (i_state == LT_ACTIVE) && !i_link_clear;
  assign frame_enable = (i_state == LT_ACTIVE || i_state == LT_PARAM) && !i_link_clear;

  // ==========================================================================
  // Framing and beats
  // ==========================================================================

  logic      beat_valid;
  beat_idx_t beat_idx;
  beat_t     beat;
  logic      beat_none;
  logic      beat_some;
  logic      seek;

  hsd_rx_frame u_frame (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_word           (i_word),
      .i_marker         (i_marker),
      .i_half           (i_half),
      .i_valid          (i_valid),
      .i_enable         (frame_enable),
      .i_active         (active && !i_pm_idle),
      .i_idle           (i_pm_idle),
      .i_fec            (i_fec),
      .i_parity         (i_parity),
      .i_parity_valid   (i_parity_valid),
      .i_map            (i_map),
      .i_parity_lane    (i_parity_lane),
      .o_fec_cnt        (o_fec_cnt),
      .o_framed         (o_framed),
      .o_seek           (seek),
      .o_beat_valid     (beat_valid),
      .o_beat_idx       (beat_idx),
      .o_beat           (beat),
      .o_beat_none      (beat_none),
      .o_beat_some      (beat_some),
      .o_lost_lock      (o_lost_lock),
      .o_evt_marker_miss(o_evt_marker_miss)
  );

  // ==========================================================================
  // Flit hold and CRCs
  // ==========================================================================

  // Beats stay here until the verdict one cycle after beat 3. Dispatch of
  // chunk k reads slot k in the cycle before the next flit's beat k lands.
  beat_t [BEATS_PER_FLIT-1:0] hold_r;
  crc_t                       crc_acc_r;
  crc_t                       crc0_r;
  crc_t                       crc1_r;
  crc_t                       crc_full;
  crc_t                       crc_tail;
  crc_t                       crc_start;
  logic                       flit_done_r;
  logic                       last_none_r;
  logic                       some_acc_r;

  always_ff @(posedge i_clk) begin
    if (beat_valid) hold_r[beat_idx] <= beat;
  end

  assign crc_start = beat_idx[0] ? crc_acc_r : CRC32_INIT;

  hsd_tx_crc #(
      .NBYTES(BEAT_BYTES)
  ) u_crc_full (
      .i_crc (crc_start),
      .i_data(beat),
      .o_crc (crc_full)
  );

  hsd_tx_crc #(
      .NBYTES(CRC0_BYTE)
  ) u_crc_tail (
      .i_crc (crc_acc_r),
      .i_data(beat[8*CRC0_BYTE-1:0]),
      .o_crc (crc_tail)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_acc_r   <= '0;
      crc0_r      <= '0;
      crc1_r      <= '0;
      flit_done_r <= 1'b0;
      last_none_r <= 1'b0;
      some_acc_r  <= 1'b0;
    end else begin
      flit_done_r <= beat_valid && (beat_idx == LAST_BEAT) && frame_enable;
      if (beat_valid) begin
        last_none_r <= beat_none;
        some_acc_r  <= beat_some || (some_acc_r && beat_idx != '0);
        unique case (beat_idx)
          2'd0:    crc_acc_r <= crc_full;
          2'd1:    crc0_r    <= crc_full;
          2'd2:    crc_acc_r <= crc_full;
          default: crc1_r    <= crc_tail;
        endcase
      end
    end
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================

  logic        [BEAT_W-1:CHUNK3_W] trailer;
  flit_hdr_t                       hdr;
  cred_field_t                     cred;
  logic                            crc_ok;
  logic                            bad_form;
  logic                            judged;
  logic                            counted;
  logic                            good;
  logic                            crc_err;
  seq_t                            expected;
  seq_t                            null_span;

  assign trailer = hold_r[LAST_BEAT][BEAT_W-1:CHUNK3_W];
  assign hdr = trailer[8*HDR_BYTE+:32];
  assign cred = trailer[8*CRED_BYTE+:32];
  assign crc_ok = (trailer[8*CRC0_BYTE+:32] == ~crc0_r) && (trailer[8*CRC1_BYTE+:32] == ~crc1_r);

  assign null_span = hdr.seq - expected;

  // A null flit has no tags and names the sender's next new flit, at most
  // 64 above E. A data flit has at least one tag and is never an IDLE flit.
  // SEL is only defined beside NAK.
  assign bad_form = (hdr.reserved != '0) || (hdr.sel && !hdr.nak)
                 || (!hdr.is_data && hdr.tags != {BEATS_PER_FLIT{TAG_NONE}})
                 || (!hdr.is_data && null_span > seq_t'(REPLAY_FLITS))
                 || (hdr.is_data && hdr.tags == {BEATS_PER_FLIT{TAG_NONE}})
                 || (hdr.is_data && hdr.idle);

  // Idle drops every flit until the receiver has framed again. A flit whose
  // last beat has no valid word on any lane of the map is dropped as well,
  // because the partner's lanes went idle in it. Any other flit with an
  // invalid word is a CRC error whatever its CRCs say.
  assign judged = flit_done_r && active && !i_pm_idle && !seek;
  assign counted = judged && !last_none_r;
  assign crc_err = counted && (!crc_ok || some_acc_r);
  assign good = counted && !some_acc_r && crc_ok && !bad_form;

  // ==========================================================================
  // Receive sequence and reorder buffer
  // ==========================================================================

  logic       accept;
  logic       advance;
  logic       direct;
  logic       gap;
  logic       null_at_e;
  logic       duplicate;
  logic       fallback;
  logic       fallback_start;
  logic       hole;
  logic       below_top;
  logic       held_any;
  logic       nofit_e;
  logic       rel_valid;
  chunk_tag_e rel_tag;
  logic       rel_short;
  beat_t      rel_beat;

  hsd_rx_reorder u_reorder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (i_link_clear),
      .i_active        (active),
      .i_sel_mode      (i_sel_mode),
      .i_flit_end      (flit_done_r),
      .i_good          (good),
      .i_seq           (hdr.seq),
      .i_is_data       (hdr.is_data),
      .i_tags          (hdr.tags),
      .i_flit          (hold_r),
      .o_accept        (accept),
      .o_advance       (advance),
      .o_direct        (direct),
      .o_gap           (gap),
      .o_null_at_e     (null_at_e),
      .o_duplicate     (duplicate),
      .o_fallback      (fallback),
      .o_fallback_start(fallback_start),
      .o_hole          (hole),
      .o_below_top     (below_top),
      .o_held_any      (held_any),
      .o_nofit_e       (nofit_e),
      .o_expected      (expected),
      .o_ack_valid     (o_ack_valid),
      .o_ack_seq       (o_ack_seq),
      .o_rel_valid     (rel_valid),
      .o_rel_tag       (rel_tag),
      .o_rel_short     (rel_short),
      .o_rel_beat      (rel_beat),
      .o_busy          (o_release_busy)
  );

  // ==========================================================================
  // Header outputs and events
  // ==========================================================================

  logic        hdr_valid_r;
  logic        hdr_ack_valid_r;
  seq_t        hdr_ack_r;
  logic        hdr_nak_r;
  logic        hdr_sel_r;
  cred_field_t cred_field_r;
  logic        crc_evt_r;
  logic        proto_evt_r;
  logic        fallback_evt_r;
  logic        idle_flit_r;
  logic        ack_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r     <= 1'b0;
      hdr_ack_valid_r <= 1'b0;
      hdr_ack_r       <= '0;
      hdr_nak_r       <= 1'b0;
      hdr_sel_r       <= 1'b0;
      cred_field_r    <= '0;
      crc_evt_r       <= 1'b0;
      proto_evt_r     <= 1'b0;
      fallback_evt_r  <= 1'b0;
      idle_flit_r     <= 1'b0;
    end else begin
      hdr_valid_r    <= good;
      crc_evt_r      <= crc_err;
      proto_evt_r    <= counted && !some_acc_r && crc_ok && bad_form;
      fallback_evt_r <= fallback_start;
      idle_flit_r    <= good && hdr.idle;
      if (good) begin
        hdr_ack_valid_r <= hdr.ack_valid;
        hdr_ack_r       <= hdr.ack;
        hdr_nak_r       <= hdr.nak;
        hdr_sel_r       <= hdr.sel;
        cred_field_r    <= cred;
      end
    end
  end

  assign o_hdr_valid     = hdr_valid_r;
  assign o_hdr_ack_valid = hdr_ack_valid_r;
  assign o_hdr_ack       = hdr_ack_r;
  assign o_hdr_nak       = hdr_nak_r;
  assign o_hdr_sel       = hdr_sel_r;
  assign o_evt_fallback  = fallback_evt_r;
  assign o_cred_valid    = hdr_valid_r;
  assign o_cred_field    = cred_field_r;
  assign o_evt_crc_err   = crc_evt_r;
  assign o_evt_proto_err = proto_evt_r;
  assign o_idle_flit     = idle_flit_r;

  // An ack is owed for every flit accepted and every duplicate taken since
  // the last header was built. A header built in the cycle of the change
  // still carries the old ack, so the change wins.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) ack_owed_r <= 1'b0;
    else if (accept || advance || duplicate) ack_owed_r <= 1'b1;
    else if (i_hdr_sent) ack_owed_r <= 1'b0;
  end

  assign o_ack_owed = ack_owed_r;

  // Partner HOLD, from every CRC-good flit that is well formed
  logic partner_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active) partner_hold_r <= 1'b0;
    else if (good) partner_hold_r <= hdr.hold;
  end

  assign o_partner_hold = partner_hold_r;

  // ==========================================================================
  // Chunk dispatch
  // ==========================================================================

  flit_tags_t disp_tags_r;
  beat_idx_t  disp_idx_r;
  logic       disp_busy_r;
  logic       disp_go;
  beat_idx_t  disp_idx;
  chunk_tag_e disp_tag;
  logic       chunk_valid_r;
  chunk_tag_e chunk_tag_r;
  logic       chunk_short_r;
  chunk_t     chunk_r;
  beat_idx_t  disp_beat_idx;
  beat_t      disp_beat;

  // Go-back-N: chunk 0 leaves in the verdict cycle, the others in the three
  // after it. Selective: chunks come from the reorder buffer.
  always_comb begin
    disp_go  = direct || disp_busy_r;
    disp_idx = direct ? '0 : disp_idx_r;
    disp_tag = direct ? hdr.tags[0] : disp_tags_r[disp_idx_r];
  end

  // The beat is chosen from registers alone and chunk_r loads in every
  // cycle, so that the verdict drives no 512-bit select. Its content only
  // counts with o_chunk_valid.
  always_comb begin
    disp_beat_idx = flit_done_r ? '0 : disp_idx_r;
    disp_beat     = hold_r[disp_beat_idx];
    if (disp_beat_idx == LAST_BEAT) disp_beat[BEAT_W-1:CHUNK3_W] = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      disp_tags_r   <= {BEATS_PER_FLIT{TAG_NONE}};
      disp_idx_r    <= '0;
      disp_busy_r   <= 1'b0;
      chunk_valid_r <= 1'b0;
      chunk_tag_r   <= TAG_NONE;
      chunk_short_r <= 1'b0;
    end else begin
      if (direct) disp_tags_r <= hdr.tags;
      disp_idx_r  <= disp_idx + 1'b1;
      disp_busy_r <= disp_go && (disp_idx != LAST_BEAT);
      if (disp_go) begin
        chunk_valid_r <= disp_tag != TAG_NONE;
        chunk_tag_r   <= disp_tag;
        chunk_short_r <= disp_idx == LAST_BEAT;
      end else begin
        chunk_valid_r <= rel_valid && (rel_tag != TAG_NONE);
        chunk_tag_r   <= rel_valid ? rel_tag : TAG_NONE;
        chunk_short_r <= rel_valid && rel_short;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    chunk_r <= rel_valid ? rel_beat : disp_beat;
  end

  assign o_chunk_valid = chunk_valid_r;
  assign o_chunk_tag   = chunk_tag_r;
  assign o_chunk_short = chunk_short_r;
  assign o_chunk       = chunk_r;

  // ==========================================================================
  // NAK
  // ==========================================================================

  // Go-back-N: one NAK per episode, sent again when the timer runs out
  // before the expected flit arrives. A null flit that names E closes the
  // episode, because the sender then has nothing the receiver lacks.
  // Selective: one NAK when a hole opens, and one at each later E that is a
  // hole below a held flit. A hole seen only through null flits waits for the
  // timer, which restarts whenever E advances, so a go-back-N replay that
  // fills it in order costs no NAKs.
  logic       episode_r;
  logic       sel_open_r;
  seq_t       sel_target_r;
  logic       nak_req_r;
  logic       nak_sel_r;
  logic       timer_run_r;
  logic [9:0] timer_r;
  logic       sel_rules;
  logic       sel_new;
  logic       sel_passed;
  logic       gbn_owed;
  logic       e_moves;
  logic       sel_evt_r;

  assign sel_rules  = i_sel_mode && !fallback && !fallback_start;
  assign sel_new    = active && hole && !sel_open_r;
  assign sel_passed = sel_open_r && sel_target_r != expected;
  assign gbn_owed   = nak_req_r && !nak_sel_r;
  assign e_moves    = accept || advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      episode_r    <= 1'b0;
      sel_open_r   <= 1'b0;
      sel_target_r <= '0;
      nak_req_r    <= 1'b0;
      nak_sel_r    <= 1'b0;
      timer_run_r  <= 1'b0;
      timer_r      <= '0;
    end else if (sel_rules) begin
      episode_r <= 1'b0;
      if (!active) begin
        sel_open_r  <= 1'b0;
        nak_req_r   <= 1'b0;
        timer_run_r <= 1'b0;
      end else if (nofit_e) begin
        sel_open_r  <= 1'b0;
        nak_req_r   <= 1'b1;
        nak_sel_r   <= 1'b0;
        timer_run_r <= 1'b0;
      end else if (gbn_owed) begin
        // A go-back-N NAK is never turned into a selective one
        if (i_nak_sent) nak_req_r <= 1'b0;
      end else if (sel_passed) begin
        sel_target_r <= expected;
        if (hole && held_any) begin
          nak_req_r   <= 1'b1;
          nak_sel_r   <= 1'b1;
          timer_run_r <= 1'b0;
        end else if (!below_top) begin
          sel_open_r  <= 1'b0;
          nak_req_r   <= 1'b0;
          timer_run_r <= 1'b0;
        end else begin
          nak_req_r   <= 1'b0;
          timer_run_r <= 1'b1;
          timer_r     <= i_nak_timeout;
        end
      end else if (sel_new) begin
        sel_open_r   <= 1'b1;
        sel_target_r <= expected;
        nak_req_r    <= 1'b1;
        nak_sel_r    <= 1'b1;
        timer_run_r  <= 1'b0;
      end else if (nak_req_r && i_nak_sent) begin
        nak_req_r   <= 1'b0;
        timer_run_r <= 1'b1;
        timer_r     <= i_nak_timeout;
      end else if (timer_run_r) begin
        if (timer_r == '0) begin
          nak_req_r   <= sel_open_r && hole;
          nak_sel_r   <= 1'b1;
          timer_run_r <= 1'b0;
        end else begin
          timer_r <= timer_r - 1'b1;
        end
      end

      // A selective request still pending when E moves is dropped here, not
      // one cycle later, because the flit that takes it would already carry
      // the new ack and so NAK a number that the rules have not yet judged.
      if (active && e_moves && !nofit_e && !gbn_owed) nak_req_r <= 1'b0;
    end else if (accept || null_at_e) begin
      episode_r   <= 1'b0;
      sel_open_r  <= 1'b0;
      nak_req_r   <= 1'b0;
      timer_run_r <= 1'b0;
    end else begin
      sel_open_r <= 1'b0;
      if ((crc_err || gap) && !episode_r) begin
        episode_r <= 1'b1;
        nak_req_r <= 1'b1;
        nak_sel_r <= 1'b0;
      end else if (nak_req_r && i_nak_sent) begin
        nak_req_r   <= 1'b0;
        timer_run_r <= 1'b1;
        timer_r     <= i_nak_timeout;
      end else if (timer_run_r && active) begin
        if (timer_r == '0) begin
          nak_req_r   <= 1'b1;
          timer_run_r <= 1'b0;
        end else begin
          timer_r <= timer_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sel_evt_r <= 1'b0;
    else sel_evt_r <= i_nak_sent && nak_req_r && nak_sel_r;
  end

  assign o_nak_req          = nak_req_r;
  assign o_nak_sel          = nak_sel_r;
  assign o_evt_sel_nak_sent = sel_evt_r;

  // ==========================================================================
  // CRC error burst
  // ==========================================================================

  // Ages in flits of the most recent errors, newest first. A burst is the
  // current error plus count - 1 earlier ones younger than the window.
  logic [BURST_HIST-1:0][7:0] age_r;
  logic [BURST_HIST-1:0]      age_valid_r;
  logic [BURST_HIST-1:0][7:0] age_inc;
  logic                       burst_hit;
  logic                       crc_burst_r;
  logic                       flit_seen;

  assign flit_seen = counted;

  always_comb begin
    for (int k = 0; k < BURST_HIST; k++) age_inc[k] = (age_r[k] == '1) ? age_r[k] : age_r[k] + 1'b1;
    burst_hit = 1'b0;
    if (i_burst_count == 4'd1) burst_hit = 1'b1;
    else if (i_burst_count != 4'd0) begin
      burst_hit = age_valid_r[i_burst_count-4'd2] && (age_inc[i_burst_count-4'd2] < i_burst_window);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      age_r       <= '0;
      age_valid_r <= '0;
      crc_burst_r <= 1'b0;
    end else begin
      if (flit_seen) begin
        if (crc_err) begin
          age_r       <= {age_inc[BURST_HIST-2:0], 8'd0};
          age_valid_r <= {age_valid_r[BURST_HIST-2:0], 1'b1};
        end else begin
          age_r <= age_inc;
        end
      end
      if (crc_err && burst_hit) crc_burst_r <= 1'b1;
      else if (i_state != LT_ACTIVE) crc_burst_r <= 1'b0;
    end
  end

  assign o_crc_burst = crc_burst_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_nak_sent :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_nak_sent |-> o_nak_req)
  else $error("hsd_rx: NAK sent without a request");
  a_accept_good :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    accept |-> crc_ok && hdr.is_data && active)
  else $error("hsd_rx: accepted a flit that breaks the rules");
  a_dispatch_gap :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) direct |-> !disp_busy_r)
  else $error("hsd_rx: dispatch overlaps the next flit");
  a_short_last :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_chunk_valid && o_chunk_short |-> (o_chunk[SLOTS_PER_CHUNK-1] == NOP_SLOT))
  else $error("hsd_rx: short chunk with a fourth slot");
  a_tag_valid :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_chunk_valid |-> (o_chunk_tag != TAG_NONE))
  else $error("hsd_rx: chunk without a tag");
  a_one_source :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(disp_go && rel_valid))
  else $error("hsd_rx: direct dispatch meets a release");
  a_sel_nak :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_nak_req && o_nak_sel |-> i_sel_mode)
  else $error("hsd_rx: selective NAK in go-back-N mode");
  a_sel_nak_names_e :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_nak_req && o_nak_sel |-> sel_open_r && (sel_target_r == expected))
  else $error("hsd_rx: selective NAK for a number other than E");
  a_idle_drop :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_pm_idle |-> !good && !crc_err)
  else $error("hsd_rx: flit judged during idle");
  a_idle_flit_null :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_idle_flit |-> o_hdr_valid)
  else $error("hsd_rx: IDLE flit without its header");
  a_partner_hold_change :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $changed(
      o_partner_hold
  ) |-> o_hdr_valid || $past(
      !active
  ))
  else $error("hsd_rx: partner HOLD changed without a good flit or a clear");
  a_no_accept_frozen :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) (i_state != LT_ACTIVE) |-> !accept)
  else $error("hsd_rx: flit accepted outside the active state");
`endif

endmodule
