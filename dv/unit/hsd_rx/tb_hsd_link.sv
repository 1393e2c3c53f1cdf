// ============================================================================
// tb_hsd_link.sv : transmit to receive loopback testbench
// ============================================================================

module tb_hsd_link;
  import hsd_pkg::*;
  import hsd_tb_lfsr_pkg::*;

  import "DPI-C" function int unsigned hsd_zlib_crc32(
    input bit [2047:0] data,
    input int nbytes
  );

  localparam int unsigned QDEPTH = 32;
  localparam int unsigned CH_DELAY = 3;
  localparam int unsigned RP_WINDOW = 64;
  localparam int unsigned RP_TIMEOUT = 700;
  localparam int unsigned FLIT_BYTES = 256;
  localparam int unsigned PAYLOAD_BITS = 8 * HDR_BYTE;
  localparam int unsigned LAST_BASE = BEAT_BYTES * (BEATS_PER_FLIT - 1);
  localparam int unsigned F_HDR = LAST_BASE + HDR_BYTE;
  localparam int unsigned F_CRED = LAST_BASE + CRED_BYTE;
  localparam int unsigned F_CRC0 = LAST_BASE + CRC0_BYTE;
  localparam int unsigned F_CRC1 = LAST_BASE + CRC1_BYTE;
  localparam longint unsigned WATCHDOG = 400_000;
  localparam int unsigned RX_VERDICT = 4;
  localparam int unsigned FEC_DELAY = 2;
  // The ack shows a new E one cycle after the advance, and a NAK timer
  // restarted by it raises the request the timeout plus two cycles later.
  localparam int unsigned TIMER_AFTER_ADVANCE = 3;

  typedef enum int {
    FATE_CLEAN,
    FATE_BITERR,
    FATE_DROP,
    FATE_FORGE,
    FATE_DEAD,
    FATE_PART
  } fate_e;

  typedef enum int {
    KIND_NONE,
    KIND_MARKER,
    KIND_DATA
  } kind_e;

  // Transmit direction in low-power idle, as the power unit drives it
  typedef enum int {
    PM_ACTIVE,
    PM_ENTRY,
    PM_ASLEEP,
    PM_EXIT
  } pm_state_e;

  typedef enum int {
    TAIL_NONE,
    TAIL_CRC,
    TAIL_FORGE,
    TAIL_MARKER
  } tail_fault_e;

  typedef logic [8*FLIT_BYTES-1:0] flit_bits_t;

  // ==========================================================================
  // Settings
  // ==========================================================================

  int unsigned cycles = 20_000;
  int unsigned wr_pct                        [3] = '{80, 80, 80};
  int unsigned max_pkt = 12;
  int unsigned err_pm = 0;
  int unsigned drop_pm = 0;
  int unsigned forge_pm = 0;
  int unsigned spurious_pm = 0;
  int unsigned frame_lost = 0;
  int unsigned mkerr_pm = 0;
  int unsigned lock_lane = 99;
  bit          half = 1'b0;
  int unsigned weight                        [3] = '{1, 1, 1};
  int unsigned nak_timeout = 256;
  int unsigned burst_count = 4;
  int unsigned burst_window = 64;
  int unsigned min_eff = 0;
  int unsigned share_tol = 0;
  int unsigned max_latency = 0;
  bit          sparse_axi = 1'b0;
  bit          verbose = 1'b0;
  int unsigned retrain_at = '1;
  int unsigned clear_at = '1;
  int unsigned reset_at = '1;
  int unsigned disruptions = 0;
  bit          sel_mode = 1'b0;
  int unsigned kill_times = 1;
  bit          kill_first = 1'b0;
  bit          kill_last = 1'b0;
  int unsigned idle_every = 0;
  int unsigned idle_len = 0;
  int unsigned retx_delay = 0;
  int unsigned ignore_sel_naks = 0;
  int unsigned spurious_retx_pm = 0;
  bit          retrain_on_jump = 1'b0;
  bit          retrain_on_nak = 1'b0;
  int unsigned kill_at = 0;
  bit          down_on_jump = 1'b0;
  int unsigned jump_chunks = 40;
  bit          gap_null = 1'b0;
  int          stall_at = -1;
  int          max_sel_naks = -1;
  int          min_sel_naks = -1;
  tail_fault_e tail_fault = TAIL_NONE;
  int unsigned idle_rounds = 0;
  int unsigned idle_lose = 0;
  int unsigned idle_hold = 64;
  int unsigned exit_blocks = PM_EXIT_DEFAULT;
  int unsigned dead_pm = 0;
  int unsigned part_pm = 0;
  bit          idle_late = 1'b0;
  bit          idle_nak = 1'b0;
  int unsigned hold_every = 0;
  int unsigned sweep_retrains = 0;
  int unsigned sweep_clears = 0;
  bit          fec = 1'b0;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================

  logic        clk = 1'b0;
  logic        rst_n;

  always #5 clk = !clk;

  logic         [               2:0][3:0] wrr_weight;
  tx_pattern_e                            pattern;
  logic                                   link_clear;
  ltsm_state_e                            state;
  logic         [ NUM_PROTOCOLS-1:0]      egr_valid;
  logic         [ NUM_PROTOCOLS-1:0]      egr_more;
  logic         [ NUM_PROTOCOLS-1:0][2:0] egr_count;
  chunk_t       [ NUM_PROTOCOLS-1:0]      egr_slots;
  logic         [ NUM_PROTOCOLS-1:0]      egr_take;
  logic                                   egr_short;
  replay_mode_e                           rp_mode;
  seq_t                                   rp_seq;
  beat_t                                  rp_beat;
  flit_tags_t                             rp_tags;
  logic                                   beat_pre;
  beat_idx_t                              beat_pre_idx;
  logic                                   new_beat_valid;
  beat_idx_t                              new_beat_idx;
  beat_t                                  new_beat;
  logic                                   new_flit_end;
  logic                                   new_flit_data;
  flit_tags_t                             new_flit_tags;
  logic                                   ack_valid;
  seq_t                                   ack_seq;
  logic                                   nak_req;
  logic                                   nak_sent;
  cred_field_t                            cred_field;
  logic                                   cred_taken;
  data_words_t                            tx_logical;
  phy_words_t                             tx_pattern_word;
  data_words_t                            rx_word;
  logic         [NUM_DATA_LANES-1:0]      rx_marker;
  logic                                   chunk_valid;
  chunk_tag_e                             chunk_tag;
  logic                                   chunk_short;
  chunk_t                                 chunk;
  logic                                   hdr_valid;
  logic                                   hdr_ack_valid;
  seq_t                                   hdr_ack;
  logic                                   hdr_nak;
  logic                                   cred_valid;
  cred_field_t                            rx_cred_field;
  logic                                   framed;
  logic                                   lost_lock;
  logic                                   crc_burst;
  logic                                   evt_crc_err;
  logic                                   evt_proto_err;
  logic                                   evt_marker_miss;
  logic                                   nak_sel;
  logic                                   hdr_sel;
  logic                                   release_busy;
  logic                                   evt_sel_nak_sent;
  logic                                   evt_fallback;
  logic                                   link_active;
  lane_map_t                              tx_map;
  logic                                   pm_idle_req;
  logic                                   pm_exit_req;
  logic                                   pm_idle_start;
  logic                                   pm_exit_done;
  logic                                   hdr_sent;
  phy_mask_t                              elec_idle;
  logic         [NUM_DATA_LANES-1:0]      rx_valid;
  logic                                   rx_pm_idle;
  logic                                   idle_flit;
  logic                                   ack_owed;
  logic                                   hold;
  logic                                   pm_flit_busy;
  logic                                   partner_hold;
  word_t                                  rx_parity;
  logic                                   rx_parity_valid;
  lane_map_t                              rx_map;
  lane_idx_t                              rx_parity_lane;
  fec_cnt_t                               fec_cnt;

  logic         [ NUM_PROTOCOLS-1:0]      wr_valid;
  logic         [ NUM_PROTOCOLS-1:0][2:0] wr_count;
  chunk_t       [ NUM_PROTOCOLS-1:0]      wr_slots;
  logic         [ NUM_PROTOCOLS-1:0][3:0] wr_end;
  logic         [ NUM_PROTOCOLS-1:0]      wr_ready;

  // ==========================================================================
  // Egress queues and DUTs
  // ==========================================================================

  for (genvar p = 0; p < NUM_PROTOCOLS; p++) begin : g_queue
    hsd_slot_queue #(
        .DEPTH(QDEPTH)
    ) u_queue (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_clear      (link_clear),
        .i_wr_valid   (wr_valid[p]),
        .i_wr_count   (wr_count[p]),
        .i_wr_slots   (wr_slots[p]),
        .i_wr_end     (wr_end[p]),
        .o_wr_ready   (wr_ready[p]),
        .o_chunk_valid(egr_valid[p]),
        .o_chunk_more (egr_more[p]),
        .o_chunk_count(egr_count[p]),
        .o_chunk_slots(egr_slots[p]),
        .i_chunk_take (egr_take[p]),
        .i_chunk_short(egr_short)
    );
  end

  hsd_tx u_tx (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_wrr_weight      (wrr_weight),
      .i_pattern         (pattern),
      .i_half            (half),
      .i_link_clear      (link_clear),
      .i_egr_valid       (egr_valid),
      .i_egr_more        (egr_more),
      .i_egr_count       (egr_count),
      .i_egr_slots       (egr_slots),
      .o_egr_take        (egr_take),
      .o_egr_short       (egr_short),
      .i_rp_mode         (rp_mode),
      .i_rp_seq          (rp_seq),
      .i_rp_beat         (rp_beat),
      .i_rp_tags         (rp_tags),
      .o_beat_pre        (beat_pre),
      .o_beat_pre_idx    (beat_pre_idx),
      .o_new_beat_valid  (new_beat_valid),
      .o_new_beat_idx    (new_beat_idx),
      .o_new_beat        (new_beat),
      .o_new_flit_end    (new_flit_end),
      .o_new_flit_data   (new_flit_data),
      .o_new_flit_tags   (new_flit_tags),
      .i_ack_valid       (ack_valid),
      .i_ack_seq         (ack_seq),
      .i_nak_req         (nak_req),
      .o_nak_sent        (nak_sent),
      .i_cred_field      (cred_field),
      .o_cred_field_taken(cred_taken),
      .o_tx_logical      (tx_logical),
      .o_tx_parity       (),
      .o_tx_pattern_word (tx_pattern_word),
      .o_tx_pattern      (),
      .i_nak_sel         (nak_sel),
      .i_link_active     (link_active),
      .i_tx_map          (tx_map),
      .i_fec             (1'b0),
      .i_parity_lane     ('1),
      .i_pm_idle_req     (pm_idle_req),
      .i_pm_exit_req     (pm_exit_req),
      .i_pm_exit_blocks  (pm_exit_t'(exit_blocks)),
      .o_pm_idle_start   (pm_idle_start),
      .o_pm_exit_done    (pm_exit_done),
      .o_hdr_sent        (hdr_sent),
      .o_phy_tx_elec_idle(elec_idle),
      .i_hold            (hold),
      .o_pm_flit_busy    (pm_flit_busy),
      .i_test_enable     (1'b0)
  );

  assign link_active = (state == LT_ACTIVE);

  always_comb begin
    for (int l = 0; l < NUM_DATA_LANES; l++) tx_map[l] = lane_idx_t'(l);
  end

  hsd_rx u_rx (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_word            (rx_word),
      .i_marker          (rx_marker),
      .i_half            (half),
      .i_state           (state),
      .i_link_clear      (link_clear),
      .i_nak_timeout     (10'(nak_timeout)),
      .i_burst_count     (4'(burst_count)),
      .i_burst_window    (8'(burst_window)),
      .o_chunk_valid     (chunk_valid),
      .o_chunk_tag       (chunk_tag),
      .o_chunk_short     (chunk_short),
      .o_chunk           (chunk),
      .o_hdr_valid       (hdr_valid),
      .o_hdr_ack_valid   (hdr_ack_valid),
      .o_hdr_ack         (hdr_ack),
      .o_hdr_nak         (hdr_nak),
      .o_cred_valid      (cred_valid),
      .o_cred_field      (rx_cred_field),
      .o_ack_valid       (ack_valid),
      .o_ack_seq         (ack_seq),
      .o_nak_req         (nak_req),
      .i_nak_sent        (nak_sent),
      .o_framed          (framed),
      .o_lost_lock       (lost_lock),
      .o_crc_burst       (crc_burst),
      .o_evt_crc_err     (evt_crc_err),
      .o_evt_proto_err   (evt_proto_err),
      .o_evt_marker_miss (evt_marker_miss),
      .i_sel_mode        (sel_mode),
      .o_nak_sel         (nak_sel),
      .o_hdr_sel         (hdr_sel),
      .o_release_busy    (release_busy),
      .o_evt_sel_nak_sent(evt_sel_nak_sent),
      .o_evt_fallback    (evt_fallback),
      .i_valid           (rx_valid),
      .i_pm_idle         (rx_pm_idle),
      .o_idle_flit       (idle_flit),
      .o_ack_owed        (ack_owed),
      .i_hdr_sent        (hdr_sent),
      .o_partner_hold    (partner_hold),
      .i_fec             (fec),
      .i_parity          (rx_parity),
      .i_parity_valid    (rx_parity_valid),
      .i_map             (rx_map),
      .i_parity_lane     (rx_parity_lane),
      .o_fec_cnt         (fec_cnt)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  longint unsigned checks = 0;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // ==========================================================================
  // Slot streams
  // ==========================================================================

  slot_t           src_slot          [NUM_PROTOCOLS] [$];
  bit              src_end           [NUM_PROTOCOLS] [$];
  slot_t           written           [NUM_PROTOCOLS] [$];
  longint unsigned write_time        [NUM_PROTOCOLS] [$];
  int unsigned     next_id           [NUM_PROTOCOLS];
  int unsigned     rx_ptr            [NUM_PROTOCOLS];
  bit              rx_open           [NUM_PROTOCOLS];
  bit              writing = 1'b0;
  longint unsigned delivered         [NUM_PROTOCOLS];
  longint unsigned taken_chunks      [NUM_PROTOCOLS];
  longint unsigned worst_latency = 0;

  function automatic slot_t make_slot(int unsigned p, int unsigned id, int unsigned idx,
                                      int unsigned len);
    slot_t s;
    s[127:120] = 8'hA0 | 8'(p);
    s[119:96]  = 24'(id);
    s[95:80]   = 16'(idx);
    s[79:64]   = 16'(len);
    s[63:32]   = (id * 32'h9E37_79B9) ^ (idx << 8) ^ p;
    s[31:0]    = ~(id + idx * 32'h85EB_CA6B);
    return s;
  endfunction

  function automatic bit slot_is_end(slot_t s);
    return s[95:80] == s[79:64] - 16'd1;
  endfunction

  task automatic new_packet(int unsigned p);
    int unsigned len;
    len = 1 + ($urandom % max_pkt);
    if ($urandom % 4 == 0) len = 1;
    if (sparse_axi && p == PROTO_AXI) len = 1;
    for (int unsigned i = 0; i < len; i++) begin
      src_slot[p].push_back(make_slot(p, next_id[p], i, len));
      src_end[p].push_back(i == len - 1);
    end
    next_id[p]++;
  endtask

  // Writers finish the packet they have started before they stop
  task automatic drive_writers();
    int unsigned n;
    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      wr_valid[p] = 1'b0;
      wr_count[p] = 3'd0;
      wr_slots[p] = '0;
      wr_end[p]   = '0;
      if (rst_n && (($urandom % 100) < wr_pct[p]) && (writing || src_slot[p].size() != 0)) begin
        n = 1 + ($urandom % 4);
        if (wr_pct[p] >= 100) n = 4;
        if (writing) begin
          while (src_slot[p].size() < n) new_packet(p);
        end else if (src_slot[p].size() < n) begin
          n = src_slot[p].size();
        end
        wr_valid[p] = 1'b1;
        wr_count[p] = 3'(n);
        for (int unsigned k = 0; k < n; k++) begin
          wr_slots[p][k] = src_slot[p][k];
          wr_end[p][k]   = src_end[p][k];
        end
      end
    end
  endtask

  task automatic sample_writers();
    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      if (wr_valid[p] && wr_ready[p]) begin
        for (int unsigned k = 0; k < wr_count[p]; k++) begin
          written[p].push_back(src_slot[p].pop_front());
          write_time[p].push_back(cycle);
          void'(src_end[p].pop_front());
        end
      end
    end
  endtask

  // Received chunk: slots in order, padding only between packets
  task automatic receive_chunk(int unsigned p, chunk_t c, bit short_chunk);
    int unsigned n;
    n = short_chunk ? 3 : 4;
    for (int unsigned k = 0; k < n; k++) begin
      if (c[k] == NOP_SLOT) begin
        if (rx_open[p]) fail($sformatf("padding inside a packet of protocol %0d", p));
      end else if (rx_ptr[p] >= written[p].size()) begin
        fail($sformatf("protocol %0d: slot %h never written", p, c[k]));
      end else begin
        checks++;
        if (c[k] != written[p][rx_ptr[p]]) begin
          fail($sformatf(
               "protocol %0d slot %0d: got %h, expected %h",
               p,
               rx_ptr[p],
               c[k],
               written[p][rx_ptr[p]]
               ));
        end
        if (cycle - write_time[p][rx_ptr[p]] > worst_latency && p == PROTO_AXI) begin
          worst_latency = cycle - write_time[p][rx_ptr[p]];
        end
        rx_open[p] = !slot_is_end(c[k]);
        rx_ptr[p]++;
        delivered[p]++;
      end
    end
  endtask

  // ==========================================================================
  // Replay stand-in
  // ==========================================================================

  beat_t           store_beat           [           256] [BEATS_PER_FLIT];
  flit_tags_t      store_tags           [           256];
  seq_t            next_seq = '0;
  seq_t            unacked_q            [             $];
  bit              replay_on = 1'b0;
  int unsigned     replay_idx = 0;
  replay_mode_e    cur_mode = RP_NULL;
  seq_t            cur_seq = '0;
  beat_t           new_beats            [BEATS_PER_FLIT];
  longint unsigned last_progress = 0;
  longint unsigned replays = 0;
  bit              bc_valid = 1'b0;
  beat_idx_t       bc_idx = '0;
  seq_t            retx_q               [             $];
  longint unsigned naks_idle_sender = 0;
  bit              null_due = 1'b0;
  longint unsigned retx_due             [             $];
  bit              rp_from_retx = 1'b0;
  longint unsigned sel_naks_rcvd = 0;
  longint unsigned retransmissions = 0;
  bit              gap_due = 1'b0;
  bit              sender_hold = 1'b0;
  bit              stall_done = 1'b0;
  bit              pm_hold = 1'b0;

  // At full width the next flit is chosen in the cycle that ends a new flit,
  // so a data flit ending now already holds its sequence number. A null
  // flit names the next new number in both replay modes.
  task automatic rp_decide();
    bit ending;
    ending = bc_valid && bc_idx == 2'd3 && cur_mode == RP_NEW && new_flit_data;
    rp_from_retx = 1'b0;
    if (sender_hold || pm_hold) begin
      rp_mode = RP_NULL;
      rp_seq  = next_seq + seq_t'(ending);
    end else if ((replay_on && gap_due) || null_due) begin
      // Null flit in front of a replay, as the replay buffer sends it
      rp_mode = RP_NULL;
      rp_seq  = next_seq + seq_t'(ending);
    end else if (replay_on && replay_idx < unacked_q.size()) begin
      rp_mode = RP_REPLAY;
      rp_seq  = unacked_q[replay_idx];
    end else if (replay_on && ending && replay_idx == unacked_q.size()) begin
      rp_mode = RP_REPLAY;
      rp_seq  = next_seq;
    end else if (!replay_on && retx_q.size() != 0 && retx_due[0] <= cycle) begin
      rp_mode      = RP_REPLAY;
      rp_seq       = retx_q[0];
      rp_from_retx = 1'b1;
    end else if (stall_at >= 0 && !stall_done && next_seq + seq_t'(ending) == seq_t'(stall_at)
                 && unacked_q.size() + int'(ending) != 0) begin
      // No new flit until every flit before the stall number is acked
      rp_mode = RP_NULL;
      rp_seq  = next_seq + seq_t'(ending);
    end else if (unacked_q.size() + int'(ending) < RP_WINDOW) begin
      if (stall_at >= 0 && next_seq + seq_t'(ending) == seq_t'(stall_at)) stall_done = 1'b1;
      rp_mode = RP_NEW;
      rp_seq  = next_seq + seq_t'(ending);
    end else begin
      rp_mode = RP_NULL;
      rp_seq  = next_seq + seq_t'(ending);
    end
  endtask

  function automatic bit outstanding(seq_t s);
    seq_t d;
    if (unacked_q.size() == 0) return 1'b0;
    d = s - unacked_q[0];
    return int'(d) < unacked_q.size();
  endfunction

  // One retransmission per selective NAK, unless queued or not outstanding
  task automatic queue_retx(seq_t s, longint unsigned due);
    if (!outstanding(s)) return;
    foreach (retx_q[i]) if (retx_q[i] == s) return;
    retx_q.push_back(s);
    retx_due.push_back(due);
  endtask

  task automatic purge_retx();
    for (int i = retx_q.size() - 1; i >= 0; i--) begin
      if (!outstanding(retx_q[i])) begin
        retx_q.delete(i);
        retx_due.delete(i);
      end
    end
  endtask

  function automatic bit seq_covered(seq_t s, seq_t ack);
    seq_t d;
    d = ack - s;
    return !d[SEQ_W-1];
  endfunction

  task automatic rp_header(bit ack_ok, seq_t ack, bit nak, bit sel);
    if (ack_ok) begin
      while (unacked_q.size() != 0 && seq_covered(
          unacked_q[0], ack
      )) begin
        void'(unacked_q.pop_front());
        if (replay_idx != 0) replay_idx--;
        last_progress = cycle;
      end
      purge_retx();
    end
    if (nak && sel && sel_mode) begin
      sel_naks_rcvd++;
      if (verbose) $display("%0d: selective NAK received, ack %0b/%0d", cycle, ack_ok, ack);
      if (sel_naks_rcvd > ignore_sel_naks)
        queue_retx(ack_ok ? ack + seq_t'(1) : seq_t'(0), cycle + retx_delay);
    end else if (nak && unacked_q.size() == 0) begin
      // Nothing outstanding: one null flit and no replay
      naks_idle_sender++;
      null_due = 1'b1;
    end else if (nak) begin
      retx_q.delete();
      retx_due.delete();
      if (verbose)
        $display(
            "%0d: NAK received, replay of %0d flits from %0d",
            cycle,
            unacked_q.size(),
            unacked_q.size() != 0 ? unacked_q[0] : 0
        );
      replay_on = 1'b1;
      replay_idx = 0;
      gap_due = gap_null;
      replays++;
    end
  endtask

  // ==========================================================================
  // Transmit expectation
  // ==========================================================================

  logic            [8*F_CRC0-1:0] exp_flit_q           [$];
  bit                             exp_last_idle_q      [$];
  logic            [8*F_CRC0-1:0] exp_flit;
  flit_tags_t                     bc_tags;
  longint unsigned                flits_sent = 0;
  longint unsigned                data_flits = 0;

  // IDLE flits: the header fields latched at the entry decision, the flits
  // still to send as IDLE flits and whether the current flit is one
  flit_hdr_t                      idle_hdr;
  cred_field_t                    idle_cred;
  int unsigned                    entry_left = 0;
  bit                             entry_due = 1'b0;
  bit                             cur_idle = 1'b0;
  bit                             cur_last_idle = 1'b0;
  longint unsigned                idle_flits_sent = 0;

  bit                             m_flit_busy = 1'b0;
  bit                             bc_take = 1'b0;
  bit                             bc_end = 1'b0;

  task automatic tx_expect();
    beat_t      b;
    chunk_tag_e tag;
    flit_hdr_t  h;
    int         taken;
    bit         hdr_due;
    bit         idle_take;

    // The ack, NAK and credit field are taken in beat 3 of every flit but
    // an IDLE flit, and at the entry decision for both IDLE flits
    bc_take   = bc_valid && egr_take != '0;
    bc_end    = bc_valid && bc_idx == 2'd3;
    hdr_due   = bc_valid && bc_idx == 2'd3 && !cur_idle;
    idle_take = pm_idle_req && link_active;
    if (hdr_sent != (hdr_due || idle_take))
      fail($sformatf("header sent %0b, expected %0b", hdr_sent, hdr_due || idle_take));
    if (idle_take) begin
      if (!cred_taken) fail("credit field not taken at the entry decision");
      if (nak_sent != nak_req) fail("NAK sent at the entry decision does not follow the request");
      idle_hdr           = '0;
      idle_hdr.ack_valid = ack_valid;
      idle_hdr.ack       = ack_valid ? ack_seq : '0;
      idle_hdr.nak       = nak_req;
      idle_hdr.sel       = nak_req && nak_sel;
      idle_cred          = cred_field;
      entry_due          = 1'b1;
    end

    if (!bc_valid) begin
      if (cred_taken && !idle_take) fail("credit field taken outside beat 3");
      if (nak_sent && !idle_take) fail("NAK sent outside beat 3");
      return;
    end

    // Chunk of this beat by flit source
    b     = '0;
    tag   = TAG_NONE;
    taken = -1;
    for (int p = 0; p < NUM_PROTOCOLS; p++) if (egr_take[p]) taken = p;
    if (taken >= 0 && cur_mode != RP_NEW) fail("chunk taken outside a new flit");
    if (taken >= 0 && egr_short != (bc_idx == 2'd3)) fail("short take not on chunk 3");
    unique case (cur_mode)
      RP_NEW: begin
        if (taken >= 0) begin
          b   = egr_slots[taken];
          tag = chunk_tag_e'(taken + 1);
          taken_chunks[taken]++;
        end
        if (!new_beat_valid || new_beat_idx != bc_idx) fail("new beat not offered to replay");
      end
      RP_REPLAY: begin
        b   = store_beat[cur_seq][bc_idx];
        tag = store_tags[cur_seq][bc_idx];
      end
      default: ;
    endcase
    if (bc_idx == 2'd3) b[BEAT_W-1:PAYLOAD_BITS] = '0;
    if (cur_mode == RP_NEW) begin
      checks++;
      if (new_beat != b) fail($sformatf("new beat %0d differs from the taken chunk", bc_idx));
      new_beats[bc_idx] = new_beat;
    end
    if (bc_idx == 2'd3) exp_flit[8*LAST_BASE+:PAYLOAD_BITS] = b[PAYLOAD_BITS-1:0];
    else exp_flit[512*bc_idx+:512] = b;
    bc_tags[bc_idx] = tag;

    if (bc_idx != 2'd3) begin
      if (cred_taken && !idle_take) fail("credit field taken outside beat 3");
      return;
    end

    // Header fields as sampled in beat 3, or as latched for an IDLE flit
    if (cur_idle) begin
      if (cred_taken && !idle_take) fail("credit field taken for an IDLE flit");
      if (nak_sent && !idle_take) fail("NAK sent in an IDLE flit");
      h = idle_hdr;
      exp_flit[8*F_CRED+:32] = idle_cred;
      idle_flits_sent++;
    end else begin
      if (!cred_taken) fail("credit field not taken in beat 3");
      if (nak_sent != nak_req) fail("NAK sent does not follow the request");
      h                      = '0;
      h.ack_valid            = ack_valid;
      h.ack                  = ack_valid ? ack_seq : '0;
      h.nak                  = nak_req;
      h.sel                  = nak_req && nak_sel;
      h.hold                 = hold;
      exp_flit[8*F_CRED+:32] = cred_field;
    end
    h.tags    = bc_tags;
    h.is_data = (bc_tags != {BEATS_PER_FLIT{TAG_NONE}});
    if (cur_mode == RP_NULL || cur_idle) h.is_data = 1'b0;
    if (!h.is_data) h.tags = '0;
    h.idle = cur_idle;
    h.seq = cur_seq;
    exp_flit[8*F_HDR+:32] = h;
    exp_flit_q.push_back(exp_flit);
    exp_last_idle_q.push_back(cur_last_idle);

    if (cur_mode == RP_NEW) begin
      if (!new_flit_end) fail("new flit end missing");
      if (new_flit_data != h.is_data) fail("new flit data flag wrong");
      if (h.is_data && new_flit_tags != bc_tags) fail("new flit tags wrong");
      if (h.is_data) begin
        for (int k = 0; k < BEATS_PER_FLIT; k++) store_beat[cur_seq][k] = new_beats[k];
        store_tags[cur_seq] = bc_tags;
        unacked_q.push_back(cur_seq);
        if (unacked_q.size() == 1) last_progress = cycle;
        next_seq++;
      end
    end else if (new_flit_end) begin
      fail("new flit end outside a new flit");
    end
    flits_sent++;
    if (h.is_data) data_flits++;
  endtask

  // ==========================================================================
  // Transmit lane monitor
  // ==========================================================================

  lfsr_t           mon_lfsr             [NUM_DATA_LANES];
  bit              mon_framed = 1'b0;
  bit              mon_asleep = 1'b0;
  bit              mon_sleep_due = 1'b0;
  bit              mon_pad = 1'b0;
  int unsigned     mon_exit_words = 0;
  bit              mon_valid = 1'b1;
  longint unsigned exits_seen = 0;
  int unsigned     mon_pos = 0;
  int unsigned     mon_flits = 0;
  int unsigned     mon_flit_no = 0;
  flit_bits_t      mon_flit;
  flit_bits_t      flit_log             [int];
  longint unsigned markers_seen = 0;

  // Labels handed to the channel with each cycle's words
  kind_e           mon_kind;
  int unsigned     mon_kind_flit;
  int unsigned     mon_kind_pos;
  data_words_t     mon_plain;

  function automatic int unsigned active_lanes();
    return half ? NUM_HALF_LANES : NUM_DATA_LANES;
  endfunction

  function automatic int unsigned cycles_per_flit();
    return half ? 8 : 4;
  endfunction

  function automatic int unsigned word_byte(int unsigned pos, int unsigned lane);
    if (half) return 64 * (pos / 2) + 32 * (pos % 2) + 4 * lane;
    return 64 * pos + 4 * lane;
  endfunction

  task automatic check_flit(flit_bits_t f);
    bit [2047:0] bytes;
    int unsigned crc0;
    int unsigned crc1;
    bytes = f;
    crc0  = hsd_zlib_crc32(bytes, 128);
    bytes = f >> (8 * 128);
    crc1  = hsd_zlib_crc32(bytes, 120);
    checks++;
    if (f[8*F_CRC0+:32] != crc0)
      fail($sformatf("flit %0d CRC0 %h, zlib %h", mon_flit_no, f[8*F_CRC0+:32], crc0));
    if (f[8*F_CRC1+:32] != crc1)
      fail($sformatf("flit %0d CRC1 %h, zlib %h", mon_flit_no, f[8*F_CRC1+:32], crc1));
    if (exp_flit_q.size() == 0) begin
      fail("flit on the lanes that was never built");
    end else begin
      logic [8*F_CRC0-1:0] e;
      e = exp_flit_q.pop_front();
      mon_sleep_due = exp_last_idle_q.pop_front();
      if (f[8*F_CRC0-1:0] != e) begin
        for (int b = 0; b < F_CRC0; b += 8) begin
          if (f[8*b+:64] != e[8*b+:64]) begin
            fail($sformatf(
                 "flit %0d bytes %0d..%0d: %h, expected %h",
                 mon_flit_no,
                 b,
                 b + 7,
                 f[8*b+:64],
                 e[8*b+:64]
                 ));
          end
        end
      end
    end
  endtask

  task automatic monitor_tx();
    bit all_marker;
    if (pattern != PAT_FLIT) begin
      mon_framed = 1'b0;
      mon_asleep = 1'b0;
    end
    mon_kind   = KIND_NONE;
    mon_valid  = 1'b1;
    all_marker = 1'b1;
    for (int l = 0; l < int'(active_lanes()); l++)
      if (tx_logical[l] != MARKER_WORD) all_marker = 1'b0;
    if (half) begin
      for (int l = NUM_HALF_LANES; l < NUM_DATA_LANES; l++) begin
        if (tx_logical[l] != '0) fail($sformatf("idle lane %0d not zero at half width", l));
      end
    end

    // After the second IDLE flit the logical lanes carry a driven pad word
    // and then hold it undriven until the exit blocks, and the marker after
    // them reseeds the lanes. The pad is the zero word. The receiver keeps
    // counting flit positions over these words until it is idle.
    if (mon_framed && mon_asleep) begin
      if (tx_logical == '0 && mon_exit_words == 0) begin
        mon_valid = mon_pad;
        mon_pad   = 1'b0;
      end else if (!all_marker) begin
        // The PHY delivers no valid word from the first two exit blocks
        mon_exit_words++;
        mon_valid = mon_exit_words > 2 * TBLOCK_WORDS;
      end
      if (all_marker && mon_exit_words != 0) begin
        if (verbose) $display("%0d: exit marker after %0d words", cycle, mon_exit_words);
        mon_asleep     = 1'b0;
        mon_exit_words = 0;
        mon_flits      = 0;
        mon_pos        = 0;
        exits_seen++;
        mon_kind = KIND_MARKER;
        for (int l = 0; l < NUM_DATA_LANES; l++) mon_lfsr[l] = ref_seed(l);
      end else if (mon_pos == 0 && mon_flits == MARKER_INTERVAL) begin
        mon_kind  = KIND_MARKER;
        mon_flits = 0;
      end else begin
        mon_pos++;
        if (mon_pos == cycles_per_flit()) begin
          mon_pos = 0;
          mon_flits++;
        end
      end
      return;
    end

    if (!mon_framed) begin
      if (all_marker && pattern == PAT_FLIT) begin
        exp_flit_q.delete();
        mon_framed = 1'b1;
        mon_pos    = 0;
        mon_flits  = 0;
      end else begin
        return;
      end
    end else if (mon_pos == 0 && mon_flits == MARKER_INTERVAL) begin
      if (!all_marker) fail("marker missing after 256 flits");
      mon_flits = 0;
    end else begin
      // Flit word
      if (mon_pos == 0 && all_marker)
        fail($sformatf("marker inside the flit stream after %0d flits", mon_flits));
      mon_kind      = KIND_DATA;
      mon_kind_flit = mon_flit_no;
      mon_kind_pos  = mon_pos;
      for (int l = 0; l < int'(active_lanes()); l++) begin
        mon_plain[l] = tx_logical[l] ^ ref_word(mon_lfsr[l]);
        mon_lfsr[l] = ref_advance(mon_lfsr[l]);
        mon_flit[8*word_byte(mon_pos, l)+:32] = mon_plain[l];
      end
      mon_pos++;
      if (mon_pos == cycles_per_flit()) begin
        check_flit(mon_flit);
        flit_log[mon_flit_no] = mon_flit;
        mon_flit_no++;
        mon_flits++;
        mon_pos = 0;
        if (mon_sleep_due) begin
          mon_asleep = 1'b1;
          mon_pad    = 1'b1;
        end
        mon_sleep_due = 1'b0;
      end
      return;
    end

    // Marker cycle
    if (verbose) $display("%0d: marker on the lanes after flit %0d", cycle, mon_flit_no);
    mon_kind = KIND_MARKER;
    markers_seen++;
    for (int l = 0; l < NUM_DATA_LANES; l++) mon_lfsr[l] = ref_seed(l);
  endtask

  // ==========================================================================
  // Channel
  // ==========================================================================

  data_words_t                          ch_words               [CH_DELAY];
  data_words_t                          ch_plain               [CH_DELAY];
  bit                                   ch_valid               [CH_DELAY];
  int unsigned                          part_pos;
  int unsigned                          part_lane;
  kind_e                                ch_kind                [CH_DELAY];
  int unsigned                          ch_flit                [CH_DELAY];
  int unsigned                          ch_pos                 [CH_DELAY];
  fate_e                                fate                   [int];
  bit                                   fec_bad                [int];
  int unsigned                          err_pos;
  int unsigned                          err_lane;
  int unsigned                          err_bit;
  flit_bits_t                           forge_flit             [int];
  int unsigned                          lock_markers = 0;
  bit                                   model_framed = 1'b0;
  longint unsigned                      pend_due               [       $];
  int unsigned                          pend_flit              [       $];
  longint unsigned                      mark_due               [       $];
  logic            [NUM_DATA_LANES-1:0] mark_hit               [       $];

  // Receive idle as the power unit drives it, and whether the receiver has
  // framed again since
  bit                                   rxm_idle = 1'b0;
  bit                                   rxm_seek = 1'b0;
  int unsigned                          rxm_idle_fall = 0;
  int unsigned                          rxm_invalid = 0;
  longint unsigned                      idle_flit_due = 0;
  longint unsigned                      rx_idle_by_flit = 0;
  longint unsigned                      rx_idle_by_invalid = 0;
  longint unsigned                      reframes = 0;
  longint unsigned                      idle_dropped = 0;
  longint unsigned                      dead_flits = 0;
  longint unsigned                      part_flits = 0;

  function automatic bit votes_ok(logic [NUM_DATA_LANES-1:0] hit);
    int unsigned votes;
    votes = 0;
    for (int l = 0; l < int'(active_lanes()); l++) votes += hit[l];
    return votes * 2 >= active_lanes();
  endfunction

  // Marker checks of the receiver model
  int unsigned     miss_run             [NUM_DATA_LANES];
  longint unsigned exp_marker_miss = 0;
  longint unsigned obs_marker_miss = 0;
  bit              exp_lost_lock = 1'b0;
  longint unsigned exp_lost_lock_at = 0;

  // A dropped flit leaves a null flit in its place, which names the
  // sender's next new number as a real one would
  function automatic flit_bits_t make_null(seq_t next);
    flit_bits_t fl;
    flit_hdr_t h;
    bit [2047:0] bytes;
    fl               = '0;
    h                = '0;
    h.seq            = next;
    fl[8*F_HDR+:32]  = h;
    bytes            = fl;
    fl[8*F_CRC0+:32] = hsd_zlib_crc32(bytes, 128);
    bytes            = fl >> 1024;
    fl[8*F_CRC1+:32] = hsd_zlib_crc32(bytes, 120);
    return fl;
  endfunction

  longint unsigned forged_idle = 0;

  // A CRC-good flit whose header breaks the format
  function automatic flit_bits_t make_forged();
    flit_bits_t fl;
    flit_hdr_t h;
    bit [2047:0] bytes;
    int unsigned variant;
    fl = '0;
    for (int i = 0; i < 60; i++) fl[32*i+:32] = $urandom;
    h       = flit_hdr_t'($urandom);
    h.tags  = {TAG_NONE, TAG_NONE, TAG_NONE, TAG_AXI};
    variant = $urandom % 5;
    unique case (variant)
      0: begin
        h.is_data  = 1'b1;
        h.reserved = 2'(1 + $urandom % 3);
      end
      3: begin
        // A data flit marked as an IDLE flit, well formed otherwise
        h.is_data  = 1'b1;
        h.idle     = 1'b1;
        h.reserved = '0;
        h.sel      = 1'b0;
        forged_idle++;
      end
      1: begin
        h.is_data  = 1'b0;
        h.reserved = '0;
        h.seq      = '0;
      end
      2: begin
        h.reserved = '0;
        if (sel_mode && $urandom % 2 == 0) begin
          h.is_data = 1'b1;
          h.sel     = 1'b1;
          h.nak     = 1'b0;
        end else begin
          // A null flit may name at most 64 numbers above E
          h.is_data = 1'b0;
          h.tags    = '0;
          h.sel     = 1'b0;
          h.seq     = model_expected + seq_t'(100 + $urandom % 100);
        end
      end
      default: begin
        h.is_data  = 1'b1;
        h.reserved = '0;
        h.tags     = '0;
      end
    endcase
    fl[8*F_HDR+:32] = h;
    fl[8*F_CRED+:32] = $urandom;
    bytes = fl;
    fl[8*F_CRC0+:32] = hsd_zlib_crc32(bytes, 128);
    bytes = fl >> 1024;
    fl[8*F_CRC1+:32] = hsd_zlib_crc32(bytes, 120);
    return fl;
  endfunction

  // Directed losses: listed numbers, the first data flit after link-up or
  // retrain, and the last data flit before an idle gap
  int unsigned     kill_left               [256];
  bit              first_armed = 1'b0;
  bit              idle_now = 1'b0;
  bit              last_killed = 1'b0;
  longint unsigned kills = 0;
  bit              tail_armed = 1'b0;

  int unsigned     idle_kills_left = 0;
  bit              quiet_kill_armed = 1'b0;
  bit              kill_quiet_null = 1'b0;
  bit              kill_drop = 1'b0;
  bit              kill_pre_idle = 1'b0;

  function automatic bit directed_kill(int unsigned f);
    flit_hdr_t h;
    bit        hit;
    if (!flit_log.exists(f)) return 1'b0;
    h = flit_log[f][8*F_HDR+:32];
    if (h.idle && idle_kills_left != 0) begin
      idle_kills_left--;
      kills++;
      if (verbose) $display("%0d: IDLE flit %0d corrupted on purpose", cycle, f);
      return 1'b1;
    end
    if (!h.is_data && !h.idle && quiet_kill_armed) begin
      quiet_kill_armed = 1'b0;
      kills++;
      if (verbose) $display("%0d: null flit %0d (seq %0d) corrupted on purpose", cycle, f, h.seq);
      return 1'b1;
    end
    if (!h.is_data) return 1'b0;
    hit = 1'b0;
    if (kill_left[h.seq] != 0) begin
      kill_left[h.seq]--;
      hit = 1'b1;
    end
    if (first_armed) begin
      first_armed = 1'b0;
      hit = 1'b1;
    end
    if (kill_at != 0 && cycle >= kill_at) begin
      kill_at = 0;
      hit = 1'b1;
    end
    if (kill_last && idle_now && !last_killed && h.seq == next_seq - seq_t'(1)
        && egr_valid == '0 && src_slot[0].size() == 0 && src_slot[1].size() == 0
        && src_slot[2].size() == 0) begin
      last_killed = 1'b1;
      hit = 1'b1;
    end
    if (hit) begin
      kills++;
      if (verbose) $display("%0d: flit %0d (seq %0d) corrupted on purpose", cycle, f, h.seq);
    end
    return hit;
  endfunction

  task automatic channel();
    data_words_t                      w;
    data_words_t                      p;
    kind_e                            k;
    int unsigned                      f;
    int unsigned                      pos;
    logic        [NUM_DATA_LANES-1:0] hit;
    logic        [NUM_DATA_LANES-1:0] valid_lanes;
    bit                               ch_valid_out;
    word_t                            parity;
    logic                             parity_valid;

    w = ch_words[CH_DELAY-1];
    p = ch_plain[CH_DELAY-1];
    k = ch_kind[CH_DELAY-1];
    f = ch_flit[CH_DELAY-1];
    pos = ch_pos[CH_DELAY-1];
    valid_lanes = ch_valid[CH_DELAY-1] ? '1 : '0;
    ch_valid_out = ch_valid[CH_DELAY-1];
    for (int i = CH_DELAY - 1; i > 0; i--) begin
      ch_words[i] = ch_words[i-1];
      ch_plain[i] = ch_plain[i-1];
      ch_kind[i]  = ch_kind[i-1];
      ch_flit[i]  = ch_flit[i-1];
      ch_pos[i]   = ch_pos[i-1];
      ch_valid[i] = ch_valid[i-1];
    end
    ch_words[0] = tx_logical;
    ch_plain[0] = mon_plain;
    ch_kind[0]  = mon_kind;
    ch_flit[0]  = mon_kind_flit;
    ch_pos[0]   = mon_kind_pos;
    ch_valid[0] = mon_valid;

    // Fate of a flit, decided at its first word
    if (k == KIND_DATA && pos == 0) begin
      fate[f] = FATE_CLEAN;
      fec_bad.delete(f);
      if (($urandom % 1000) < err_pm) begin
        fate[f]  = FATE_BITERR;
        err_pos  = $urandom % cycles_per_flit();
        err_lane = $urandom % active_lanes();
        err_bit  = $urandom % 32;
      end else if (($urandom % 1000) < drop_pm) begin
        fate[f]       = FATE_DROP;
        forge_flit[f] = make_null(next_seq);
      end else if (($urandom % 1000) < forge_pm) begin
        fate[f]       = FATE_FORGE;
        forge_flit[f] = make_forged();
      end else if (($urandom % 1000) < dead_pm) begin
        fate[f] = FATE_DEAD;
      end else if (($urandom % 1000) < part_pm) begin
        fate[f]   = FATE_PART;
        part_pos  = $urandom % cycles_per_flit();
        part_lane = $urandom % active_lanes();
      end
      // A directed loss as a flit that vanishes, leaving a good null flit
      // in its place. The flit is complete in the log here at full width.
      if (kill_drop && fate[f] == FATE_CLEAN && directed_kill(f)) begin
        fate[f]       = FATE_DROP;
        forge_flit[f] = make_null(next_seq);
      end
      if (tail_armed && tail_fault == TAIL_CRC) begin
        tail_armed = 1'b0;
        fate[f]    = FATE_BITERR;
        err_pos    = $urandom % cycles_per_flit();
        err_lane   = $urandom % active_lanes();
        err_bit    = $urandom % 32;
      end else if (tail_armed && tail_fault == TAIL_FORGE) begin
        tail_armed    = 1'b0;
        fate[f]       = FATE_FORGE;
        forge_flit[f] = make_forged();
      end
    end
    if (k == KIND_DATA && pos == cycles_per_flit() - 1 && fate[f] == FATE_CLEAN && !kill_drop &&
        directed_kill(
            f
        )) begin
      fate[f]  = FATE_BITERR;
      err_pos  = pos;
      err_lane = $urandom % active_lanes();
      err_bit  = $urandom % 32;
    end
    if (k == KIND_DATA && fate[f] == FATE_BITERR && pos == err_pos && !fec) begin
      w[err_lane][err_bit] = !w[err_lane][err_bit];
    end
    if (k == KIND_DATA && fate[f] == FATE_DROP) begin
      for (int l = 0; l < int'(active_lanes()); l++) begin
        w[l] = w[l] ^ p[l] ^ forge_flit[f][8*word_byte(pos, l)+:32];
      end
    end

    // No valid word on any lane, or one invalid word on one lane that
    // still carries its data
    if (k == KIND_DATA && fate[f] == FATE_DEAD) begin
      valid_lanes  = '0;
      w            = '0;
      ch_valid_out = 1'b0;
    end
    if (k == KIND_DATA && fate[f] == FATE_PART && pos == part_pos) valid_lanes[part_lane] = 1'b0;
    if (k == KIND_DATA && fate[f] == FATE_FORGE) begin
      for (int l = 0; l < int'(active_lanes()); l++) begin
        w[l] = w[l] ^ p[l] ^ forge_flit[f][8*word_byte(pos, l)+:32];
      end
    end

    // With FEC a single bit error is corrected, so the flit is corrupted
    // by an uncorrectable pattern instead
    fec_channel(k, f, k == KIND_DATA && fate[f] == FATE_BITERR && pos == err_pos && fec,
                ch_valid_out, valid_lanes, w, parity, parity_valid);
    if (!fec) begin
      parity       = '0;
      parity_valid = 1'b1;
    end

    // The marker that frames the receiver loses up to half of its lanes.
    // Bit indices are drawn into a variable first, because Verilator
    // evaluates the index of a compound assignment twice and then often
    // flips nothing.
    if (k == KIND_MARKER && !model_framed) begin
      for (int unsigned l = 0; l < frame_lost && l < active_lanes() / 2; l++) begin
        int unsigned bit_index;
        bit_index = $urandom % 32;
        w[active_lanes()-1-l][bit_index] = !w[active_lanes()-1-l][bit_index];
      end
    end

    // Marker errors on counted markers
    if (k == KIND_MARKER && model_framed) begin
      if (($urandom % 1000) < mkerr_pm) begin
        int unsigned lane;
        int unsigned bit_index;
        lane               = $urandom % active_lanes();
        bit_index          = $urandom % 32;
        w[lane][bit_index] = !w[lane][bit_index];
      end
      if (tail_armed && tail_fault == TAIL_MARKER) begin
        int unsigned lane;
        tail_armed = 1'b0;
        lane       = $urandom % active_lanes();
        w[lane][0] ^= 1'b1;
      end
      if (lock_lane < active_lanes() && lock_markers < 4 && cycle > cycles / 4) begin
        w[lock_lane][0] ^= 1'b1;
        lock_markers++;
      end
    end

    for (int l = 0; l < NUM_DATA_LANES; l++) hit[l] = (w[l] == MARKER_WORD);
    rx_word         <= w;
    rx_marker       <= hit;
    rx_valid        <= valid_lanes;
    rx_parity       <= parity;
    rx_parity_valid <= parity_valid;

    // The power unit ends receive idle in the cycle in which the exit marker
    // reaches the receiver, or a few cycles later
    if (k == KIND_MARKER && rxm_idle && votes_ok(hit)) begin
      if (idle_late) rxm_idle_fall = 3;
      else begin
        rx_pm_idle <= 1'b0;
        rxm_idle = 1'b0;
      end
    end
    // The receiver sees a word one cycle after it leaves the channel and
    // decides on a flit RX_VERDICT cycles after its last word has left.
    if (k == KIND_MARKER) begin
      mark_due.push_back(cycle + 1);
      mark_hit.push_back(hit);
    end
    if (k == KIND_DATA && pos == cycles_per_flit() - 1) begin
      pend_due.push_back(cycle + RX_VERDICT + (fec ? FEC_DELAY : 0));
      pend_flit.push_back(int'(f));
    end
  endtask

  // ==========================================================================
  // Lane FEC model
  // ==========================================================================

  typedef enum int {
    FEC_NONE,
    FEC_SINGLE,
    FEC_BURST,
    FEC_DOUBLE,
    FEC_PARITY,
    FEC_NO_PARITY,
    FEC_FORCED
  } fec_err_e;

  typedef struct {
    longint unsigned due;
    fec_cnt_t        cnt;
    bit              known;
  } fec_expect_t;

  int unsigned fec_single_pm = 0;
  int unsigned fec_burst_pm = 0;
  int unsigned fec_double_pm = 0;
  int unsigned fec_parity_pm = 0;
  int unsigned fec_no_parity_pm = 0;

  // Cycle to counts: the channel cycle, decoder stages, the count register
  // and the read one cycle after it
  localparam int unsigned FEC_CNT_DUE = 4;

  bit              [7:0] gf_exp                    [          512];
  int unsigned           gf_log                    [          256];
  logic            [4:0] fec_perm                  [NUM_PHY_LANES];
  fec_expect_t           fec_exp_q                 [            $];
  longint unsigned       fec_err_cycles            [ FEC_FORCED+1];
  longint unsigned       fec_obs_corrected = 0;
  longint unsigned       fec_obs_uncorrectable = 0;
  longint unsigned       fec_obs_lane_bytes = 0;
  longint unsigned       fec_miscorrected = 0;
  longint unsigned       fec_unknown = 0;
  longint unsigned       fec_cnt_checks = 0;
  longint unsigned       fec_bad_flits = 0;

  // Pattern of the cycle that left the channel, judged in the next cycle
  bit                    fec_pend = 1'b0;
  bit                    fec_pend_eligible;
  bit                    fec_pend_valid;
  int unsigned           fec_pend_flit;
  data_words_t           fec_pend_words;
  word_t                 fec_pend_parity;
  longint unsigned       fec_pend_due;

  function automatic void gf_tables();
    int unsigned value;
    value = 1;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = 8'(value);
      gf_exp[i+255] = 8'(value);
      gf_log[value] = i;
      value = value << 1;
      if (value >= 256) value = value ^ 'h11D;
    end
    gf_exp[510] = gf_exp[0];
    gf_exp[511] = gf_exp[1];
    gf_log[0]   = 0;
  endfunction

  function automatic bit [7:0] gf_times(bit [7:0] a, bit [7:0] b);
    if (a == 0 || b == 0) return 8'h00;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic int unsigned fec_symbols();
    return half ? 18 : 34;
  endfunction

  // Byte of codeword w at position i: check bytes on the parity lane, data
  // symbol k on lane k / 2
  function automatic bit [7:0] fec_get(data_words_t words, word_t parity, int unsigned w,
                                       int unsigned i);
    int unsigned b;
    b = 8 * (2 * (i % 2) + w);
    if (i < 2) return parity[b+:8];
    return words[i/2-1][b+:8];
  endfunction

  function automatic word_t fec_encode(data_words_t words);
    word_t parity;
    parity = '0;
    for (int unsigned w = 0; w < 2; w++) begin
      bit [7:0] a;
      bit [7:0] b;
      bit [7:0] c1;
      a = 0;
      b = 0;
      for (int unsigned i = 2; i < fec_symbols(); i++) begin
        a = a ^ fec_get(words, '0, w, i);
        b = b ^ gf_times(fec_get(words, '0, w, i), gf_exp[i]);
      end
      c1                 = gf_times(a ^ b, 8'hF4);
      parity[8*w+:8]     = a ^ c1;
      parity[8*(2+w)+:8] = c1;
    end
    return parity;
  endfunction

  // Check symbols of the examples in the specification
  task automatic fec_self_check();
    bit                 save_half;
    data_words_t        words;
    word_t              parity;
    bit          [15:0] expect_checks[6];
    save_half = half;
    expect_checks = '{16'h0302, 16'h0020, 16'h7161, 16'hBFBF, 16'h9898, 16'hE9E8};
    for (int row = 0; row < 6; row++) begin
      half  = (row == 2 || row == 4);
      words = '0;
      for (int unsigned k = 0; k < fec_symbols() - 2; k++) begin
        bit [7:0] symbol;
        unique case (row)
          0, 1:    symbol = (row == 0) ? 8'(k == 0) : 8'(k + 1);
          2:       symbol = 8'(k + 1);
          3, 4:    symbol = 8'hFF;
          default: symbol = 8'(k == 31);
        endcase
        words[k/2][8*(2*(k%2))+:8] = symbol;
      end
      parity = fec_encode(words);
      if ({parity[16+:8], parity[0+:8]} != expect_checks[row])
        fail($sformatf(
             "encoder example %0d: c1 c0 %h %h, expected %h",
             row,
             parity[16+:8],
             parity[0+:8],
             expect_checks[row]
             ));
      checks++;
    end
    half = save_half;
  endtask

  // Physical lane of codeword position i
  function automatic int unsigned fec_phy_lane(int unsigned i);
    if (i < 2) return rx_parity_lane;
    return rx_map[i/2-1];
  endfunction

  // Counts of a decoded cycle from its error pattern alone. Sets bad when
  // a data byte is still wrong after the decoder, or a codeword is
  // uncorrectable.
  function automatic fec_cnt_t fec_predict(data_words_t errs, word_t perr, output bit bad);
    fec_cnt_t cnt;
    cnt = '0;
    bad = 1'b0;
    for (int unsigned w = 0; w < 2; w++) begin
      bit          [7:0] s0;
      bit          [7:0] s1;
      int                at;
      int unsigned       weight;
      s0     = 0;
      s1     = 0;
      weight = 0;
      for (int unsigned i = 0; i < fec_symbols(); i++) begin
        bit [7:0] e;
        e  = fec_get(errs, perr, w, i);
        s0 = s0 ^ e;
        s1 = s1 ^ gf_times(e, gf_exp[i]);
        weight += (e != 0);
      end
      at = -1;
      if (s0 != 0 && s1 != 0) begin
        int unsigned j;
        j = (gf_log[s1] + 255 - gf_log[s0]) % 255;
        if (j < fec_symbols()) at = int'(j);
      end
      if ((s0 != 0 || s1 != 0) && at < 0) begin
        cnt.uncorrectable++;
        bad = 1'b1;
      end else begin
        if (at >= 0) begin
          cnt.corrected++;
          cnt.lane[fec_phy_lane(at)]++;
          if (weight != 1 || fec_get(errs, perr, w, at) != s0) fec_miscorrected++;
        end
        for (int unsigned i = 2; i < fec_symbols(); i++) begin
          bit [7:0] e;
          e = fec_get(errs, perr, w, i);
          if (int'(i) == at) e = e ^ s0;
          if (e != 0) bad = 1'b1;
        end
      end
    end
    return cnt;
  endfunction

  // Random receive map, and a parity lane outside it
  task automatic fec_pick_map();
    for (int p = 0; p < NUM_PHY_LANES; p++) fec_perm[p] = 5'(p);
    for (int p = NUM_PHY_LANES - 1; p > 0; p--) begin
      int unsigned q;
      logic [4:0] t;
      q           = $urandom % (p + 1);
      t           = fec_perm[p];
      fec_perm[p] = fec_perm[q];
      fec_perm[q] = t;
    end
    for (int l = 0; l < NUM_DATA_LANES; l++) rx_map[l] = fec_perm[l];
    rx_parity_lane = half ? fec_perm[NUM_HALF_LANES] : fec_perm[NUM_DATA_LANES];
  endtask

  function automatic word_t random_byte_at(int unsigned b);
    word_t e;
    e         = '0;
    e[8*b+:8] = 8'(1 + $urandom % 255);
    return e;
  endfunction

  // Errors of one cycle, added to the words and the parity word
  task automatic fec_inject(fec_err_e kind, inout data_words_t errs, inout word_t perr,
                            output bit parity_valid);
    int unsigned lane;
    parity_valid = 1'b1;
    lane         = $urandom % (active_lanes() + 1);
    unique case (kind)
      FEC_SINGLE, FEC_PARITY, FEC_NO_PARITY: begin
        if (kind == FEC_PARITY || lane == active_lanes()) perr = random_byte_at($urandom % 4);
        else errs[lane] = random_byte_at($urandom % 4);
        if (kind == FEC_NO_PARITY) begin
          parity_valid = 1'b0;
          if ($urandom % 2 == 0) begin
            errs = '0;
            perr = '0;
          end
        end
      end
      FEC_BURST: begin
        int unsigned length;
        int unsigned start;
        word_t       e;
        length = 1 + $urandom % 9;
        start  = $urandom % (33 - length);
        e      = '0;
        for (int unsigned i = 0; i < length; i++)
        e[start+i] = (i == 0 || i == length - 1) || $urandom % 2;
        if (lane == active_lanes()) perr = e;
        else errs[lane] = e;
      end
      FEC_DOUBLE: begin
        int unsigned w;
        int unsigned i;
        int unsigned j;
        // One in four hits both check bytes, which leaves the data intact
        // and fails the flit on the decoder's verdict alone
        w = $urandom % 2;
        i = $urandom % fec_symbols();
        j = (i + 1 + $urandom % (fec_symbols() - 1)) % fec_symbols();
        if ($urandom % 4 == 0) begin
          i = 0;
          j = 1;
        end
        for (int unsigned n = 0; n < 2; n++) begin
          int unsigned pos;
          int unsigned b;
          bit [7:0] v;
          pos = (n == 0) ? i : j;
          b   = 8 * (2 * (pos % 2) + w);
          v   = 8'(1 + $urandom % 255);
          if (pos < 2) perr[b+:8] = v;
          else errs[pos/2-1][b+:8] = v;
        end
      end
      default: begin
        // Equal bytes at two positions of one codeword give S0 = 0, which
        // no decoder takes for a correctable error
        int unsigned other;
        int unsigned b;
        bit [7:0] v;
        other                = (err_lane + 1 + $urandom % (active_lanes() - 1)) % active_lanes();
        b                    = 8 * (err_bit / 8);
        v                    = 8'(1 << (err_bit % 8));
        errs[err_lane][b+:8] = v;
        errs[other][b+:8]    = v;
      end
    endcase
  endtask

  // The cycle of the previous channel call is sampled by the receiver in
  // this cycle, with the state and clear now in force
  task automatic fec_settle();
    fec_expect_t x;
    bit          bad;
    if (!fec_pend) return;
    fec_pend = 1'b0;
    x.due    = fec_pend_due;
    x.cnt    = '0;
    x.known  = fec_pend_eligible || (fec_pend_words == '0 && fec_pend_parity == '0);
    bad      = 1'b0;
    if ((fec_pend_words != '0 || fec_pend_parity != '0) && fec_pend_eligible && fec_pend_valid &&
        (state == LT_ACTIVE || state == LT_PARAM) && !link_clear && rst_n) begin
      x.cnt = fec_predict(fec_pend_words, fec_pend_parity, bad);
    end else if (fec_pend_words != '0) begin
      bad = 1'b1;
    end
    if (!x.known) fec_unknown++;
    if (verbose && bad)
      $display(
          "%0d: FEC flit %0d bad, eligible %0b valid %0b state %0d clear %0b counts %h",
          cycle,
          fec_pend_flit,
          fec_pend_eligible,
          fec_pend_valid,
          state,
          link_clear,
          x.cnt
      );
    if (bad && !fec_bad.exists(fec_pend_flit)) begin
      fec_bad[fec_pend_flit] = 1'b1;
      fec_bad_flits++;
    end
    fec_exp_q.push_back(x);
  endtask

  task automatic fec_check();
    fec_expect_t x;
    x.known = 1'b1;
    x.cnt   = '0;
    while (fec_exp_q.size() != 0 && fec_exp_q[0].due < cycle) void'(fec_exp_q.pop_front());
    if (fec_exp_q.size() != 0 && fec_exp_q[0].due == cycle) x = fec_exp_q.pop_front();
    if (!x.known) return;
    fec_cnt_checks++;
    if (fec_cnt !== x.cnt) fail($sformatf("FEC counts %h, expected %h", fec_cnt, x.cnt));
    fec_obs_corrected += fec_cnt.corrected;
    fec_obs_uncorrectable += fec_cnt.uncorrectable;
    for (int p = 0; p < NUM_PHY_LANES; p++) fec_obs_lane_bytes += fec_cnt.lane[p];
  endtask

  // Parity of the words as sent, then the errors of the cycle
  task automatic fec_channel(kind_e k, int unsigned f, bit forced, bit sent_valid,
                             logic [NUM_DATA_LANES-1:0] valid_lanes, inout data_words_t w,
                             output word_t parity, output logic parity_valid);
    data_words_t                      errs;
    word_t                            perr;
    fec_err_e                         kind;
    bit                               eligible;
    bit                               inject_valid;
    logic        [NUM_DATA_LANES-1:0] map_lanes;
    int unsigned                      draw;

    errs         = '0;
    perr         = '0;
    kind         = FEC_NONE;
    inject_valid = 1'b1;
    map_lanes    = half ? 16'h00FF : 16'hFFFF;
    if (k == KIND_DATA) parity = fec_encode(w);
    else if (k == KIND_MARKER) parity = MARKER_WORD;
    else parity = '0;
    eligible = fec && k == KIND_DATA && model_framed && !rxm_seek && !rx_pm_idle &&
        state == LT_ACTIVE && !link_clear && rst_n;

    draw = (eligible && fate[f] == FATE_CLEAN) ? $urandom % 1000 : 1000;
    if (forced) kind = FEC_FORCED;
    else if (!eligible || fate[f] != FATE_CLEAN) kind = FEC_NONE;
    else if (draw < fec_single_pm) kind = FEC_SINGLE;
    else if (draw < fec_single_pm + fec_burst_pm) kind = FEC_BURST;
    else if (draw < fec_single_pm + fec_burst_pm + fec_double_pm) kind = FEC_DOUBLE;
    else if (draw < fec_single_pm + fec_burst_pm + fec_double_pm + fec_parity_pm) kind = FEC_PARITY;
    else if (draw < fec_single_pm + fec_burst_pm + fec_double_pm + fec_parity_pm + fec_no_parity_pm)
      kind = FEC_NO_PARITY;
    if (kind != FEC_NONE) fec_inject(kind, errs, perr, inject_valid);
    fec_err_cycles[kind]++;

    for (int l = 0; l < NUM_DATA_LANES; l++) w[l] = w[l] ^ errs[l];
    parity            = parity ^ perr;
    parity_valid      = sent_valid && inject_valid;
    fec_pend          = 1'b1;
    fec_pend_eligible = eligible;
    fec_pend_valid    = ((valid_lanes & map_lanes) == map_lanes) && parity_valid;
    fec_pend_flit     = f;
    fec_pend_words    = errs;
    fec_pend_parity   = perr;
    fec_pend_due      = cycle + FEC_CNT_DUE;
  endtask

  // ==========================================================================
  // Receiver model
  // ==========================================================================

  // Partner HOLD: the bit of the last good flit, cleared outside the active
  // state and by a link clear, one cycle after either
  bit              m_partner_hold = 1'b0;
  bit              hold_clear_prev = 1'b1;
  longint unsigned hold_set_data = 0;
  longint unsigned hold_set_null = 0;
  longint unsigned hold_clr_data = 0;
  longint unsigned hold_clr_null = 0;
  longint unsigned hold_clr_idle = 0;
  longint unsigned hold_kept_by_error = 0;
  longint unsigned hold_clr_state = 0;
  longint unsigned hold_clr_link = 0;
  bit              hold_clear_by_link = 1'b0;

  typedef struct {
    logic        ack_valid;
    seq_t        ack;
    logic        nak;
    logic        sel;
    logic        hold;
    logic        is_data;
    logic        idle;
    cred_field_t cred;
  } hdr_exp_t;

  typedef struct {
    chunk_tag_e tag;
    chunk_t     data;
    bit         short_chunk;
  } chunk_exp_t;

  hdr_exp_t        exp_hdr_q                 [  $];
  chunk_exp_t      exp_chunk_q               [  $];
  seq_t            model_expected = '0;
  longint unsigned exp_crc_err = 0;
  longint unsigned obs_crc_err = 0;
  longint unsigned exp_proto_err = 0;
  longint unsigned obs_proto_err = 0;
  longint unsigned accepted = 0;
  longint unsigned duplicates = 0;
  bit              model_episode = 1'b0;
  longint unsigned episode_start = 0;
  longint unsigned episode_end = 0;
  bit              burst_hist                [  $];
  bit              nak_req_prev = 1'b0;
  bit              nak_raised = 1'b0;
  longint unsigned last_nak_sent = 0;
  bit              burst_prev = 1'b0;
  bit              lock_prev = 1'b0;
  longint unsigned naks = 0;
  longint unsigned nak_hold_until = 0;
  longint unsigned nak_resends = 0;
  bit              exp_burst = 1'b0;
  longint unsigned exp_burst_at = 0;

  // Ack owed: set by an acceptance or a duplicate, cleared by a header
  bit              m_ack_owed = 1'b0;
  bit              owed_set = 1'b0;
  longint unsigned dup_owed = 0;
  longint unsigned null_gaps = 0;
  longint unsigned null_closes = 0;
  bit              nak_level_failed = 1'b0;

  // Selective state: E is model_expected, R the release pointer
  seq_t            model_release = '0;
  int unsigned     release_pos = 0;
  bit              held                      [256];
  flit_bits_t      held_flit                 [256];
  int unsigned     held_count = 0;
  seq_t            model_top = '0;
  longint unsigned gbn_owed_at = 0;
  bit              fallback = 1'b0;
  seq_t            fallback_seq = '0;
  bit              fallback_now = 1'b0;
  longint unsigned exp_fallback = 0;
  longint unsigned obs_fallback = 0;
  longint unsigned fallback_at = 0;
  longint unsigned null_holes = 0;
  longint unsigned held_flits = 0;
  longint unsigned held_duplicates = 0;
  longint unsigned advances = 0;
  bit              advance_pre = 1'b0;
  seq_t            expected_pre = '0;
  bit              release_pre = 1'b0;
  longint unsigned hole_seen                 [int];
  bit              hole_now = 1'b0;
  bit              nak_open = 1'b0;
  seq_t            nak_e = '0;
  bit              nak_owed = 1'b0;
  longint unsigned owed_at = 0;
  longint unsigned restart_at = 0;
  bit              restart_by_nak = 1'b0;
  bit              timer_raised = 1'b0;
  bit              pre_open = 1'b0;
  seq_t            pre_e = '0;
  bit              pre_owed = 1'b0;
  bit              pre_hole = 1'b0;
  longint unsigned pre_restart_at = 0;
  bit              pre_restart_by_nak = 1'b0;
  longint unsigned owed_naks = 0;
  longint unsigned timer_naks = 0;
  longint unsigned sel_naks = 0;
  bit              sel_evt_due = 1'b0;
  bit              nak_sent_prev = 1'b0;
  bit              nak_sel_prev = 1'b0;
  longint unsigned dropped_sel_naks = 0;
  bit              jump_fire = 1'b0;
  bit              jump_done = 1'b0;

  task automatic accept_flit(flit_bits_t flit);
    flit_hdr_t h;
    h = flit[8*F_HDR+:32];
    for (int k = 0; k < BEATS_PER_FLIT; k++) begin
      if (h.tags[k] != TAG_NONE) begin
        chunk_exp_t c;
        c.tag         = h.tags[k];
        c.data        = flit[512*k+:512];
        c.short_chunk = (k == 3);
        if (k == 3) c.data[3] = '0;
        exp_chunk_q.push_back(c);
      end
    end
    model_expected++;
    accepted++;
    owed_set = 1'b1;
    if (!sel_mode) model_release = model_expected;
    if (model_episode) episode_end = cycle;
    model_episode = 1'b0;
  endtask

  task automatic drop_held();
    for (int i = 0; i < 256; i++) held[i] = 1'b0;
    held_count = 0;
  endtask

  // Selective rules for one CRC-good, well-formed flit
  // Top of the numbers seen: one past the highest flit above E, or the
  // number that a null flit names
  task automatic raise_top(seq_t top);
    seq_t now;
    seq_t cand;
    now  = model_top - model_expected;
    cand = top - model_expected;
    if (cand > now) model_top = top;
  endtask

  // Selective rules for one CRC-good, well-formed flit
  task automatic rx_model_sel(flit_bits_t flit, output bit gap);
    flit_hdr_t h;
    seq_t      d;
    seq_t      fit;
    h   = flit[8*F_HDR+:32];
    gap = 1'b0;
    d   = h.seq - model_expected;
    if (!h.is_data) begin
      if (d != '0 && int'(d) <= RP_WINDOW) begin
        if (fallback) gap = 1'b1;
        else if (h.seq != model_top) null_holes++;
        raise_top(h.seq);
      end
      return;
    end
    fit = h.seq - model_release;
    if (d[SEQ_W-1]) begin
      duplicates++;
      owed_set = 1'b1;
      dup_owed++;
    end else if (int'(fit) >= REORDER_FLITS) begin
      gap = 1'b1;
      raise_top(h.seq + seq_t'(1));
      if (!fallback && d == '0) begin
        gbn_owed_at = cycle;
        nak_open    = 1'b0;
        nak_owed    = 1'b0;
      end else if (!fallback) begin
        if (verbose)
          $display("%0d: seq %0d does not fit, R %0d, fallback", cycle, h.seq, model_release);
        drop_held();
        fallback     = 1'b1;
        fallback_seq = h.seq;
        fallback_now = 1'b1;
        fallback_at  = cycle;
        exp_fallback++;
      end
    end else if (held[h.seq]) begin
      duplicates++;
      held_duplicates++;
    end else if (d == '0) begin
      accept_flit(flit);
      if (fallback && model_expected == fallback_seq) fallback = 1'b0;
    end else if (fallback) begin
      gap = 1'b1;
      raise_top(h.seq + seq_t'(1));
    end else begin
      held[h.seq]      = 1'b1;
      held_flit[h.seq] = flit;
      held_count++;
      held_flits++;
      raise_top(h.seq + seq_t'(1));
    end
  endtask

  // State at the start of the cycle, before this cycle's verdict
  task automatic sel_pre();
    advance_pre        = sel_mode && !fallback && held[model_expected];
    release_pre        = (model_release != model_expected);
    expected_pre       = model_expected;
    fallback_now       = 1'b0;
    pre_open           = nak_open;
    pre_e              = nak_e;
    pre_owed           = nak_owed;
    pre_hole           = hole_now;
    pre_restart_at     = restart_at;
    pre_restart_by_nak = restart_by_nak;
  endtask

  // Advance over one held flit, release one chunk position, track holes
  task automatic sel_post();
    seq_t top_span;
    bit   below_top;
    if (state != LT_ACTIVE) begin
      drop_held();
      fallback  = 1'b0;
      model_top = model_expected;
    end else if (advance_pre && !fallback_now) begin
      held[model_expected] = 1'b0;
      held_count--;
      advances++;
      accept_flit(held_flit[model_expected]);
    end
    if (release_pre) begin
      release_pos++;
      if (release_pos == BEATS_PER_FLIT) begin
        release_pos = 0;
        model_release++;
      end
    end
    top_span = model_top - model_expected;
    if (top_span[SEQ_W-1] || !sel_mode) model_top = model_expected;

    // Selective NAK owed: a hole that opens, or a hole that E reaches with
    // a flit held above it. Any other advance of E restarts the timer.
    below_top = sel_mode && !fallback && state == LT_ACTIVE && model_top != model_expected;
    hole_now  = below_top && !held[model_expected];
    if (hole_now) hole_seen[model_expected] = cycle;
    if (!below_top) begin
      nak_open = 1'b0;
      nak_owed = 1'b0;
    end else if (!nak_open) begin
      if (hole_now) begin
        nak_open = 1'b1;
        nak_e    = model_expected;
        nak_owed = 1'b1;
        owed_at  = cycle;
        owed_naks++;
      end
    end else if (nak_e != model_expected) begin
      nak_e = model_expected;
      if (verbose)
        $display(
            "%0d: E %0d passes the NAKed hole, hole %0b held %0d",
            cycle,
            model_expected,
            hole_now,
            held_count
        );
      if (hole_now && held_count != 0) begin
        nak_owed = 1'b1;
        owed_at  = cycle;
        owed_naks++;
      end else begin
        nak_owed       = 1'b0;
        restart_at     = cycle;
        restart_by_nak = 1'b0;
        timer_raised   = 1'b0;
      end
    end

    if ((retrain_on_jump || down_on_jump) && !jump_done && exp_chunk_q.size() >= jump_chunks) begin
      jump_fire = 1'b1;
      jump_done = 1'b1;
    end
  endtask

  task automatic rx_model(int unsigned f);
    flit_bits_t flit;
    flit_hdr_t  h;
    bit         crc_bad;
    bit         gap;
    seq_t       d;
    int         errs;
    bit         forged;

    crc_bad = (fate[f] == FATE_BITERR) || (fate[f] == FATE_PART) || fec_bad.exists(f);
    fec_bad.delete(f);

    // No valid word at all: dropped without a trace
    if (fate[f] == FATE_DEAD) begin
      dead_flits++;
      fate.delete(f);
      flit_log.delete(f);
      forge_flit.delete(f);
      return;
    end
    if (fate[f] == FATE_PART) part_flits++;
    if (verbose) begin
      flit_hdr_t v;
      v = flit_log[f][8*F_HDR+:32];
      $display(
          "%0d: flit %0d out of channel, fate %0d, data %0b seq %0d ack %0b/%0d nak %0b, expected %0d",
          cycle, f, fate[f], v.is_data, v.seq, v.ack_valid, v.ack, v.nak, model_expected);
    end
    flit   = (fate[f] == FATE_DROP) ? forge_flit[f] : flit_log[f];
    forged = (fate[f] == FATE_FORGE);
    fate.delete(f);
    flit_log.delete(f);
    forge_flit.delete(f);
    h   = flit[8*F_HDR+:32];
    gap = 1'b0;

    // Burst window over received flits
    burst_hist.push_back(crc_bad);
    while (burst_hist.size() > 255) void'(burst_hist.pop_front());
    if (crc_bad && burst_count != 0 && !exp_burst) begin
      errs = 0;
      for (int i = 0; i < int'(burst_window) && i < burst_hist.size(); i++) begin
        errs += burst_hist[burst_hist.size()-1-i];
      end
      if (errs >= int'(burst_count)) begin
        exp_burst    = 1'b1;
        exp_burst_at = cycle;
      end
    end

    if (crc_bad) begin
      exp_crc_err++;
      if (m_partner_hold) hold_kept_by_error++;
    end else if (forged) begin
      exp_proto_err++;
    end else begin
      hdr_exp_t e;
      e.ack_valid = h.ack_valid;
      e.ack       = h.ack;
      e.nak       = h.nak;
      e.sel       = h.sel;
      e.hold      = h.hold;
      e.is_data   = h.is_data;
      e.idle      = h.idle;
      e.cred      = flit[8*F_CRED+:32];
      exp_hdr_q.push_back(e);
      d = h.seq - model_expected;
      if (h.idle) begin
        idle_flit_due = cycle + 1;
        rx_idle_by_flit++;
        if (verbose) $display("%0d: IDLE flit received, seq %0d", cycle, h.seq);
      end
      if (sel_mode) begin
        rx_model_sel(flit, gap);
      end else if (!h.is_data && d == '0) begin
        // A null flit that names E closes the episode
        if (model_episode) begin
          episode_end = cycle;
          null_closes++;
        end
        model_episode = 1'b0;
      end else if (!h.is_data) begin
        gap = 1'b1;
        null_gaps++;
      end else if (h.is_data && d == '0) begin
        accept_flit(flit);
      end else if (h.is_data && !d[SEQ_W-1]) begin
        gap = 1'b1;
      end else if (h.is_data) begin
        duplicates++;
        owed_set = 1'b1;
        dup_owed++;
      end
    end
    if (sel_mode && !fallback && !gap) crc_bad = 1'b0;
    if ((crc_bad || gap) && !model_episode) begin
      model_episode = 1'b1;
      episode_start = cycle;
      nak_raised    = 1'b0;
    end
  endtask

  // ==========================================================================
  // Receiver output checks
  // ==========================================================================

  // Selective NAKs name the open hole, and go-back-N NAKs follow a fallback
  task automatic check_sel_nak();
    seq_t named;
    named = ack_valid ? ack_seq + seq_t'(1) : seq_t'(0);

    if (evt_sel_nak_sent != sel_evt_due) fail("selective NAK event does not follow the NAK");
    if (nak_req_prev && nak_sel_prev && !nak_req && !nak_sent_prev) dropped_sel_naks++;
    nak_sent_prev = nak_sent;
    nak_sel_prev  = nak_sel;
    sel_evt_due   = nak_sent && nak_sel;
    if (evt_fallback) begin
      obs_fallback++;
      if (obs_fallback > exp_fallback) fail("fallback reported with every flit fitting");
    end

    // A request that no hole owes comes from the timer, at its exact cycle.
    // The receiver outputs of this cycle still follow the state from before
    // this cycle's verdict, so the checks look at that state.
    if (nak_req && nak_sel && !nak_req_prev && !pre_owed && !nak_owed) begin
      longint unsigned due;
      due = pre_restart_at + nak_timeout + (pre_restart_by_nak ? 2 : TIMER_AFTER_ADVANCE);
      nak_resends++;
      timer_raised = 1'b1;
      if (!pre_open || !pre_hole) begin
        fail($sformatf("selective NAK raised for %0d without an open hole", named));
      end else if (cycle != due) begin
        fail($sformatf(
             "selective NAK for %0d raised by the timer in cycle %0d, expected %0d",
             named,
             cycle,
             due
             ));
      end
    end

    if (nak_sent) begin
      last_nak_sent = cycle;
      naks++;
      if (nak_sel) begin
        sel_naks++;
        if (!hole_seen.exists(named) || cycle - hole_seen[named] > 12) begin
          fail($sformatf("selective NAK for flit %0d, which is no open hole", named));
        end
        if (retrain_on_nak && !jump_done) begin
          jump_fire = 1'b1;
          jump_done = 1'b1;
        end
        if (nak_owed && named == nak_e) begin
          nak_owed = 1'b0;
        end else if (pre_owed && named == pre_e) begin
          pre_owed = 1'b0;
        end else if (timer_raised && pre_open && named == pre_e) begin
          timer_naks++;
        end else begin
          fail($sformatf("selective NAK for %0d, which the rules do not call for", named));
        end
        timer_raised   = 1'b0;
        restart_at     = cycle;
        restart_by_nak = 1'b1;
      end else if (!model_episode && cycle - episode_end > 8 && cycle - gbn_owed_at > 24) begin
        fail("go-back-N NAK in selective mode without a fallback");
      end
    end

    if (state == LT_ACTIVE && cycle > nak_hold_until && nak_open) begin
      if (nak_owed && cycle - owed_at > 24) begin
        fail($sformatf("no selective NAK for the hole at %0d", nak_e));
        nak_owed = 1'b0;
      end
      if (!nak_owed && hole_now && cycle - restart_at > nak_timeout + 32) begin
        fail($sformatf("selective NAK for %0d not resent after the timer", nak_e));
        restart_at = cycle;
      end
    end
    if (model_episode && !nak_raised && cycle - episode_start > 24 && cycle > nak_hold_until) begin
      fail("no go-back-N NAK after a fallback");
      nak_raised = 1'b1;
    end
    if (nak_sent && !nak_sel) nak_raised = 1'b1;
  endtask

  task automatic check_partner_hold();
    bit exp;
    exp = hold_clear_prev ? 1'b0 : m_partner_hold;
    if (hold_clear_prev && m_partner_hold) begin
      if (hold_clear_by_link) hold_clr_link++;
      else hold_clr_state++;
    end
    if (hdr_valid && exp_hdr_q.size() != 0) begin
      hdr_exp_t e;
      e   = exp_hdr_q[0];
      exp = e.hold;
      if (e.hold && !m_partner_hold) begin
        if (e.is_data) hold_set_data++;
        else hold_set_null++;
      end
      if (!e.hold && m_partner_hold) begin
        if (e.idle) hold_clr_idle++;
        else if (e.is_data) hold_clr_data++;
        else hold_clr_null++;
      end
    end
    checks++;
    if (partner_hold !== exp) fail($sformatf("partner HOLD %0b, expected %0b", partner_hold, exp));
    m_partner_hold = exp;
  endtask

  task automatic check_rx();
    check_partner_hold();
    if (evt_proto_err) begin
      obs_proto_err++;
      if (obs_proto_err > exp_proto_err) fail("protocol error reported for a well-formed flit");
    end
    if (evt_crc_err) begin
      obs_crc_err++;
      if (obs_crc_err > exp_crc_err) fail("CRC error reported with none injected");
    end
    if (evt_marker_miss) obs_marker_miss++;

    if (hdr_valid) begin
      if (!cred_valid) fail("header without credit field");
      if (exp_hdr_q.size() == 0) begin
        fail("header reported for no good flit");
      end else begin
        hdr_exp_t e;
        e = exp_hdr_q.pop_front();
        checks++;
        if (hdr_ack_valid != e.ack_valid || hdr_ack != e.ack || hdr_nak != e.nak
            || hdr_sel != e.sel) begin
          fail($sformatf(
               "header ack %0b/%0d nak %0b sel %0b, expected %0b/%0d nak %0b sel %0b",
               hdr_ack_valid,
               hdr_ack,
               hdr_nak,
               hdr_sel,
               e.ack_valid,
               e.ack,
               e.nak,
               e.sel
               ));
        end
        if (rx_cred_field != e.cred)
          fail($sformatf("credit field %h, expected %h", rx_cred_field, e.cred));
      end
      rp_header(hdr_ack_valid, hdr_ack, hdr_nak, hdr_sel);
    end else if (cred_valid) begin
      fail("credit field without header");
    end

    if (chunk_valid) begin
      if (exp_chunk_q.size() == 0) begin
        fail("chunk dispatched from no accepted flit");
      end else begin
        chunk_exp_t e;
        e = exp_chunk_q.pop_front();
        checks++;
        if (chunk_tag != e.tag || chunk != e.data || chunk_short != e.short_chunk) begin
          fail($sformatf(
               "chunk tag %0d short %0b, expected tag %0d short %0b%s",
               chunk_tag,
               chunk_short,
               e.tag,
               e.short_chunk,
               chunk != e.data ? ", data differs" : ""
               ));
        end
        if (chunk_tag != TAG_NONE) receive_chunk(int'(chunk_tag) - 1, chunk, chunk_short);
      end
    end

    if (sel_mode) check_sel_nak();

    // No request outlives its episode, whether acceptance or a null flit
    // naming E closed it
    if (!sel_mode && nak_req && !model_episode && cycle - episode_end > 8 && cycle > nak_hold_until
        && !nak_level_failed) begin
      fail("NAK request held with no error episode open");
      nak_level_failed = 1'b1;
    end

    // NAK once per episode, again after the timer
    if (!sel_mode && nak_req && !nak_req_prev) begin
      if (!model_episode && cycle - episode_end > 8) fail("NAK raised outside an error episode");
      if (nak_raised) nak_resends++;
      if (nak_raised && cycle > nak_hold_until) begin
        if (cycle - last_nak_sent != nak_timeout + 2) begin
          fail($sformatf(
               "NAK resent %0d cycles after the last one, expected %0d",
               cycle - last_nak_sent,
               nak_timeout + 2
               ));
        end
      end
      nak_raised = 1'b1;
    end
    if (!sel_mode && model_episode && !nak_raised && cycle - episode_start > 12
        && cycle > nak_hold_until) begin
      fail("no NAK for an error episode");
      nak_raised = 1'b1;
    end
    if (!sel_mode && nak_sent) begin
      last_nak_sent = cycle;
      naks++;
    end
    if (!sel_mode && model_episode && nak_raised && !nak_req
        && cycle - last_nak_sent > nak_timeout + 8
        && cycle - episode_start > nak_timeout + 8 && cycle > nak_hold_until) begin
      fail("NAK not resent after the timer");
      last_nak_sent = cycle;
    end
    nak_req_prev = nak_req;

    // Burst and lock
    check_report(crc_burst, burst_prev, exp_burst, exp_burst_at, 8, "CRC burst",
                 "CRC burst with too few errors");
    burst_prev = crc_burst;
    check_report(lost_lock, lock_prev, exp_lost_lock, exp_lost_lock_at, 6, "lost lock",
                 "lost lock without four missed markers");
    lock_prev = lost_lock;
  endtask

  // A report must rise only when the model expects it, and within late
  // cycles of that
  task automatic check_report(input bit level, input bit level_prev, inout bit expected,
                              input longint unsigned expected_at, input int unsigned late,
                              input string name, input string unexpected);
    if (level && !level_prev) begin
      if (!expected) fail(unexpected);
      else if (cycle - expected_at > late) fail({name, " late"});
    end
    if (expected && !level && cycle - expected_at > late) begin
      fail({name, " not reported"});
      expected = 1'b0;
    end
  endtask

  // ==========================================================================
  // Clocked processes
  // ==========================================================================

  // Markers and flits reach the receiver rules in channel order
  longint unsigned judged_at = 0;
  bit              reframe_due = 1'b0;

  task automatic process_pending();
    while (mark_due.size() != 0 && mark_due[0] <= cycle) begin
      logic        [NUM_DATA_LANES-1:0] hit;
      int unsigned                      votes;
      judged_at = cycle;
      void'(mark_due.pop_front());
      hit   = mark_hit.pop_front();
      votes = 0;
      for (int l = 0; l < int'(active_lanes()); l++) votes += hit[l];
      if (model_framed && (rxm_seek || rx_pm_idle)) begin
        // Idle: a marker flag frames again, and nothing is counted
        if (votes * 2 >= active_lanes()) begin
          reframe_due = 1'b1;
          reframes++;
        end
      end else if (model_framed && state == LT_ACTIVE) begin
        bit any_miss;
        any_miss = 1'b0;
        for (int l = 0; l < int'(active_lanes()); l++) begin
          if (!hit[l]) begin
            any_miss = 1'b1;
            miss_run[l]++;
            if (miss_run[l] == 4 && !exp_lost_lock) begin
              exp_lost_lock    = 1'b1;
              exp_lost_lock_at = cycle;
            end
          end else begin
            miss_run[l] = 0;
          end
        end
        if (any_miss) exp_marker_miss++;
      end else if (!model_framed && (state == LT_ACTIVE || state == LT_PARAM)
                   && votes * 2 >= active_lanes()) begin
        model_framed = 1'b1;
      end
    end
    while (pend_due.size() != 0 && pend_due[0] <= cycle) begin
      int unsigned f;
      judged_at = cycle;
      void'(pend_due.pop_front());
      f = pend_flit.pop_front();
      if (state == LT_ACTIVE && !link_clear && (rx_pm_idle || rxm_seek)) begin
        idle_dropped++;
        fate.delete(f);
        flit_log.delete(f);
        forge_flit.delete(f);
      end else if (state == LT_ACTIVE && !link_clear) begin
        rx_model(f);
      end else begin
        fate.delete(f);
        flit_log.delete(f);
        forge_flit.delete(f);
      end
    end
  endtask

  // Link down: queues, sequence state and framing all start again
  task automatic model_flush();
    exp_flit_q.delete();
    mon_framed = 1'b0;
    mon_pos    = 0;
    for (int i = 0; i < CH_DELAY; i++) begin
      ch_words[i] = '0;
      ch_kind[i]  = KIND_NONE;
    end
    pend_due.delete();
    pend_flit.delete();
    mark_due.delete();
    mark_hit.delete();
    fate.delete();
    flit_log.delete();
    forge_flit.delete();
    model_expected = '0;
    model_release = '0;
    release_pos = 0;
    drop_held();
    fallback  = 1'b0;
    model_top = '0;
    nak_open  = 1'b0;
    nak_owed  = 1'b0;
    hole_seen.delete();
    retx_q.delete();
    retx_due.delete();
    first_armed = kill_first;
    exp_hdr_q.delete();
    exp_last_idle_q.delete();
    null_due = 1'b0;
    m_ack_owed = 1'b0;
    owed_set = 1'b0;
    rxm_idle = 1'b0;
    rxm_seek = 1'b0;
    rxm_idle_fall = 0;
    rxm_invalid = 0;
    idle_flit_due = 0;
    rx_pm_idle <= 1'b0;
    mon_asleep = 1'b0;
    mon_sleep_due = 1'b0;
    mon_exit_words = 0;
    entry_left = 0;
    entry_due = 1'b0;
    exp_chunk_q.delete();
    model_episode = 1'b0;
    nak_raised    = 1'b0;
    burst_hist.delete();
    frame_loss();
    unacked_q.delete();
    next_seq   = '0;
    replay_on  = 1'b0;
    replay_idx = 0;
    gap_due    = 1'b0;
    cur_mode   = RP_NULL;
    bc_valid   = 1'b0;
    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      src_slot[p].delete();
      src_end[p].delete();
      while (written[p].size() > rx_ptr[p]) begin
        void'(written[p].pop_back());
        void'(write_time[p].pop_back());
      end
      rx_open[p] = 1'b0;
    end
  endtask

  // Framing lost: the receiver clears lock and burst state
  task automatic frame_loss();
    model_framed  = 1'b0;
    exp_burst     = 1'b0;
    exp_lost_lock = 1'b0;
    for (int l = 0; l < NUM_DATA_LANES; l++) miss_run[l] = 0;
  endtask

  bit          rx_idle_prev = 1'b0;
  bit          idle_start_seen = 1'b0;
  bit          exit_done_seen = 1'b0;
  bit          quiet_kill_done = 1'b0;
  cred_field_t next_cred;
  beat_t       next_rp_beat;
  flit_tags_t  next_rp_tags;
  bit          running = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    if (running && !rst_n) begin
      fec_pend = 1'b0;
      fec_exp_q.delete();
    end else if (running) begin
      fec_settle();
      fec_check();
    end
    if (running && (!rst_n || link_clear)) begin
      check_rx();
      model_flush();
      m_flit_busy = 1'b0;
      rx_word   <= '0;
      rx_marker <= '0;
      rx_parity <= '0;
      nak_hold_until = cycle + 20;
    end else if (rst_n && running) begin
      if (state != LT_ACTIVE && state != LT_PARAM && model_framed) frame_loss();
      if (state != LT_ACTIVE) nak_hold_until = cycle + nak_timeout + 100;
      sel_pre();
      process_pending();
      sel_post();
      sample_writers();
      tx_expect();
      if (cred_taken) next_cred = cred_field_t'($urandom);

      // Ack owed, from the acceptances and duplicates judged in this cycle
      if (ack_owed !== m_ack_owed)
        fail($sformatf("ack owed %0b, expected %0b", ack_owed, m_ack_owed));
      m_ack_owed = owed_set || (m_ack_owed && !hdr_sent);
      owed_set   = 1'b0;

      // Receive idle as the power unit drives it: entry on a good IDLE flit
      // or on eight cycles without a valid lane, exit at the marker
      if (idle_flit !== (idle_flit_due == cycle)) begin
        fail($sformatf("IDLE flit pulse %0b, expected %0b", idle_flit, idle_flit_due == cycle));
      end
      if (state != LT_ACTIVE) begin
        rxm_idle = 1'b0;
        rxm_idle_fall = 0;
        rx_pm_idle <= 1'b0;
      end else if (idle_flit_due == cycle && !rxm_idle) begin
        rxm_idle = 1'b1;
        rx_pm_idle <= 1'b1;
      end
      if (idle_rounds != 0 && !rxm_idle && state == LT_ACTIVE &&
          (rx_valid & (half ? 16'h00FF : 16'hFFFF)) == '0) begin
        rxm_invalid++;
        if (rxm_invalid == PM_INVALID_ENTRY) begin
          rxm_idle = 1'b1;
          rx_pm_idle <= 1'b1;
          rx_idle_by_invalid++;
        end
      end else begin
        rxm_invalid = 0;
      end
      if (rxm_idle_fall != 0) begin
        rxm_idle_fall--;
        if (rxm_idle_fall == 0) begin
          rxm_idle = 1'b0;
          rx_pm_idle <= 1'b0;
        end
      end
      if (state != LT_ACTIVE && state != LT_PARAM) rxm_seek = 1'b0;
      else if (reframe_due) rxm_seek = 1'b0;
      else if (rx_pm_idle && !rx_idle_prev) rxm_seek = 1'b1;
      reframe_due  = 1'b0;
      rx_idle_prev = rx_pm_idle;
      if (pm_idle_start) idle_start_seen = 1'b1;
      if (pm_exit_done) exit_done_seen = 1'b1;

      // A null flit corrupted while the sender is quiet
      if (kill_quiet_null && idle_now && egr_valid == '0 && unacked_q.size() == 0 &&
          !quiet_kill_done) begin
        quiet_kill_armed = 1'b1;
        quiet_kill_done  = 1'b1;
      end
      if (!idle_now) quiet_kill_done = 1'b0;

      // Replay source for the next beat
      if (beat_pre) begin
        if (beat_pre_idx == 2'd0) begin
          cur_idle      = entry_left > 0 && link_active;
          cur_last_idle = cur_idle && entry_left == 1;
          if (cur_idle) entry_left--;
          cur_mode = cur_idle ? RP_NULL : rp_mode;
          cur_seq  = rp_seq;
          if (rp_mode == RP_REPLAY && rp_from_retx) begin
            void'(retx_q.pop_front());
            void'(retx_due.pop_front());
            retransmissions++;
          end else if (rp_mode == RP_REPLAY) begin
            replay_idx++;
          end else if (gap_due || null_due) begin
            gap_due  = 1'b0;
            null_due = 1'b0;
          end else if (!pm_hold && !cur_idle) begin
            replay_on = 1'b0;
          end
        end
        if (cur_mode == RP_REPLAY) begin
          next_rp_beat = store_beat[cur_seq][beat_pre_idx];
          next_rp_tags = store_tags[cur_seq];
        end else begin
          next_rp_beat = {16{$urandom}};
          next_rp_tags = flit_tags_t'($urandom);
        end
      end
      bc_valid = beat_pre;
      bc_idx   = beat_pre_idx;
      if (!link_active) entry_left = 0;
      if (entry_due) entry_left = PM_IDLE_FLITS;
      entry_due = 1'b0;

      // Replay without a NAK, which sends flits the receiver already holds
      if (!replay_on && unacked_q.size() != 0 && ($urandom % 1000) < spurious_pm) begin
        replay_on = 1'b1;
        replay_idx = 0;
        gap_due = gap_null;
        replays++;
      end

      // Retransmission without a NAK, of a held or an accepted flit
      if (!replay_on && unacked_q.size() != 0 && ($urandom % 1000) < spurious_retx_pm) begin
        queue_retx(unacked_q[$urandom%unacked_q.size()], cycle);
      end

      // Replay timeout
      if (unacked_q.size() != 0 && !replay_on && cycle - last_progress > RP_TIMEOUT) begin
        replay_on     = 1'b1;
        replay_idx    = 0;
        gap_due       = gap_null;
        last_progress = cycle;
        replays++;
      end

      check_rx();
      monitor_tx();
      channel();

      // A new flit is busy from the cycle after its first take to beat 3
      checks++;
      if (pm_flit_busy !== m_flit_busy)
        fail($sformatf("flit busy %0b, expected %0b", pm_flit_busy, m_flit_busy));
      if (bc_end) m_flit_busy = 1'b0;
      else if (bc_take) m_flit_busy = 1'b1;
    end
    hold_clear_prev    = !rst_n || link_clear || state != LT_ACTIVE;
    hold_clear_by_link = link_clear;
  end

  always @(negedge clk) begin
    if (running && hold_every != 0 && $urandom % hold_every == 0) hold = !hold;
    if (running) begin
      drive_writers();
      rp_decide();
      rp_beat    = next_rp_beat;
      rp_tags    = next_rp_tags;
      cred_field = next_cred;
    end
  end

  // ==========================================================================
  // Low-power idle of the transmit direction
  // ==========================================================================

  logic            pm_idle_req_d = 1'b0;
  logic            pm_exit_req_d = 1'b0;
  longint unsigned idle_rounds_done = 0;

  assign pm_idle_req = pm_idle_req_d;
  assign pm_exit_req = pm_exit_req_d;

  // The transmitter enters idle once it has nothing to send and every flit
  // is acknowledged, and leaves it after the hold
  task automatic idle_round();
    longint unsigned limit;
    writing = 1'b0;
    limit   = cycle + 20_000;
    while (cycle < limit && (src_slot[0].size() != 0 || src_slot[1].size() != 0 ||
                             src_slot[2].size() != 0 || egr_valid != '0 ||
                             unacked_q.size() != 0 || replay_on || retx_q.size() != 0 ||
                             nak_req || ack_owed || exp_chunk_q.size() != 0)) begin
      @(negedge clk);
    end
    if (cycle >= limit) fail("sender never quiet before the idle entry");
    if (idle_lose != 0) idle_kills_left = idle_lose;
    if (kill_pre_idle) quiet_kill_armed = 1'b1;
    pm_hold = 1'b1;
    @(negedge clk);
    idle_start_seen = 1'b0;
    pm_idle_req_d   = 1'b1;
    @(negedge clk);
    pm_idle_req_d = 1'b0;
    limit = cycle + 200;
    while (!idle_start_seen && cycle < limit) @(negedge clk);
    if (!idle_start_seen) fail("no idle start after the entry request");
    repeat (idle_hold) @(negedge clk);
    exit_done_seen = 1'b0;
    pm_exit_req_d  = 1'b1;
    @(negedge clk);
    pm_exit_req_d = 1'b0;
    limit = cycle + 400;
    while (!exit_done_seen && cycle < limit) @(negedge clk);
    if (!exit_done_seen) fail("no flit after the exit");
    pm_hold = 1'b0;
    writing = 1'b1;
    idle_kills_left = 0;
    idle_rounds_done++;
  endtask

  // ==========================================================================
  // Disruptions at each beat offset of a flit
  // ==========================================================================

  int unsigned sweep_done = 0;
  int unsigned retrain_hits[8];
  int unsigned clear_hits[8];

  // Retrain under traffic: training blocks, then flits again
  task automatic retrain();
    pattern = PAT_TBLOCK;
    state   = LT_RETRAIN;
    repeat (150) @(negedge clk);
    state      = LT_PARAM;
    pattern    = PAT_FLIT;
    replay_on  = 1'b1;
    replay_idx = 0;
    gap_due    = gap_null;
    repeat (30) @(negedge clk);
    state       = LT_ACTIVE;
    first_armed = kill_first;
    disruptions++;
  endtask

  // Returns at the falling edge before the cycle at the given offset, so
  // that a change made now is seen in that cycle
  task automatic wait_offset(int unsigned offset, output bit found);
    int unsigned idx;
    int unsigned waited;
    idx    = half ? offset / 2 : offset;
    waited = 0;
    found  = 1'b0;
    while (!found && waited < 200) begin
      @(posedge clk);
      found = beat_pre && beat_pre_idx == beat_idx_t'(idx);
      @(negedge clk);
      waited++;
    end
    if (found && half && offset % 2 == 1) @(negedge clk);
  endtask

  task automatic sweep_step();
    int unsigned offset;
    bit          found;
    offset = sweep_done % cycles_per_flit();
    wait_offset(offset, found);
    if (!found) begin
      fail("no flit for a disruption at a beat offset");
    end else if (sweep_done < sweep_retrains) begin
      retrain_hits[offset]++;
      retrain();
    end else begin
      clear_hits[offset]++;
      link_clear = 1'b1;
      @(negedge clk);
      link_clear = 1'b0;
      disruptions++;
    end
    sweep_done++;
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  longint unsigned window_start;
  longint unsigned window_slots;
  longint unsigned window_chunks[NUM_PROTOCOLS];

  initial begin
    int unsigned w;
    void'($value$plusargs("cycles=%d", cycles));
    if ($value$plusargs("wr_pct=%d", w)) wr_pct = '{w, w, w};
    void'($value$plusargs("axi_pct=%d", wr_pct[0]));
    void'($value$plusargs("msg_pct=%d", wr_pct[1]));
    void'($value$plusargs("stream_pct=%d", wr_pct[2]));
    void'($value$plusargs("max_pkt=%d", max_pkt));
    void'($value$plusargs("err_per_mille=%d", err_pm));
    void'($value$plusargs("drop_per_mille=%d", drop_pm));
    void'($value$plusargs("forge_per_mille=%d", forge_pm));
    void'($value$plusargs("spurious_replay_per_mille=%d", spurious_pm));
    void'($value$plusargs("frame_marker_lost=%d", frame_lost));
    void'($value$plusargs("marker_err_per_mille=%d", mkerr_pm));
    void'($value$plusargs("lock_lane=%d", lock_lane));
    void'($value$plusargs("weight_axi=%d", weight[0]));
    void'($value$plusargs("weight_msg=%d", weight[1]));
    void'($value$plusargs("weight_stream=%d", weight[2]));
    void'($value$plusargs("nak_timeout=%d", nak_timeout));
    void'($value$plusargs("burst_count=%d", burst_count));
    void'($value$plusargs("burst_window=%d", burst_window));
    void'($value$plusargs("min_eff=%d", min_eff));
    void'($value$plusargs("share_tol=%d", share_tol));
    void'($value$plusargs("max_latency=%d", max_latency));
    half       = $test$plusargs("half");
    sparse_axi = $test$plusargs("sparse_axi");
    verbose    = $test$plusargs("verbose");
    void'($value$plusargs("retrain_at=%d", retrain_at));
    void'($value$plusargs("clear_at=%d", clear_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    sel_mode = $test$plusargs("sel");
    for (int i = 0; i < 256; i++) kill_left[i] = 0;
    void'($value$plusargs("kill_times=%d", kill_times));
    for (int i = 0; i < 8; i++) begin
      int unsigned k;
      if ($value$plusargs($sformatf("kill%0d=%%d", i), k)) kill_left[k%256] = kill_times;
    end
    kill_first  = $test$plusargs("kill_first");
    first_armed = kill_first;
    kill_last   = $test$plusargs("kill_last");
    void'($value$plusargs("idle_every=%d", idle_every));
    void'($value$plusargs("idle_len=%d", idle_len));
    void'($value$plusargs("retx_delay=%d", retx_delay));
    void'($value$plusargs("ignore_sel_naks=%d", ignore_sel_naks));
    void'($value$plusargs("spurious_retx_per_mille=%d", spurious_retx_pm));
    retrain_on_jump = $test$plusargs("retrain_on_jump");
    retrain_on_nak  = $test$plusargs("retrain_on_nak");
    void'($value$plusargs("kill_at=%d", kill_at));
    down_on_jump = $test$plusargs("down_on_jump");
    void'($value$plusargs("jump_chunks=%d", jump_chunks));
    gap_null = $test$plusargs("gap_null");
    void'($value$plusargs("stall_at=%d", stall_at));
    void'($value$plusargs("max_sel_naks=%d", max_sel_naks));
    void'($value$plusargs("min_sel_naks=%d", min_sel_naks));
    if ($test$plusargs("tail_crc_error")) tail_fault = TAIL_CRC;
    if ($test$plusargs("tail_forged")) tail_fault = TAIL_FORGE;
    if ($test$plusargs("tail_marker_miss")) tail_fault = TAIL_MARKER;
    void'($value$plusargs("idle_rounds=%d", idle_rounds));
    void'($value$plusargs("idle_lose=%d", idle_lose));
    void'($value$plusargs("idle_hold=%d", idle_hold));
    void'($value$plusargs("exit_blocks=%d", exit_blocks));
    void'($value$plusargs("dead_per_mille=%d", dead_pm));
    void'($value$plusargs("part_per_mille=%d", part_pm));
    idle_late       = $test$plusargs("idle_late");
    kill_quiet_null = $test$plusargs("kill_quiet_null");
    kill_drop       = $test$plusargs("kill_drop");
    kill_pre_idle   = $test$plusargs("kill_pre_idle");
    void'($value$plusargs("hold_every=%d", hold_every));
    void'($value$plusargs("sweep_retrains=%d", sweep_retrains));
    void'($value$plusargs("sweep_clears=%d", sweep_clears));
    fec = $test$plusargs("fec");
    void'($value$plusargs("fec_single_per_mille=%d", fec_single_pm));
    void'($value$plusargs("fec_burst_per_mille=%d", fec_burst_pm));
    void'($value$plusargs("fec_double_per_mille=%d", fec_double_pm));
    void'($value$plusargs("fec_parity_per_mille=%d", fec_parity_pm));
    void'($value$plusargs("fec_no_parity_per_mille=%d", fec_no_parity_pm));
    gf_tables();
    fec_self_check();
    rx_map         = '0;
    rx_parity_lane = '1;
    if (fec) fec_pick_map();
    for (int i = 0; i <= FEC_FORCED; i++) fec_err_cycles[i] = 0;
    rx_parity       = '0;
    rx_parity_valid = 1'b0;
    if (kill_drop && half)
      $fatal(1, "directed drops need the whole flit logged, at full width only");

    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      wrr_weight[p]   = 4'(weight[p]);
      next_id[p]      = 1;
      rx_ptr[p]       = 0;
      rx_open[p]      = 1'b0;
      delivered[p]    = 0;
      taken_chunks[p] = 0;
    end
    for (int l = 0; l < NUM_DATA_LANES; l++) begin
      mon_lfsr[l] = ref_seed(l);
      miss_run[l] = 0;
    end
    for (int i = 0; i < CH_DELAY; i++) begin
      ch_words[i] = '0;
      ch_plain[i] = '0;
      ch_kind[i]  = KIND_NONE;
      ch_flit[i]  = 0;
      ch_pos[i]   = 0;
    end
    mon_plain     = '0;
    mon_kind      = KIND_NONE;
    mon_kind_flit = 0;
    mon_kind_pos  = 0;

    rst_n         = 1'b0;
    link_clear    = 1'b0;
    pattern       = PAT_OFF;
    state         = LT_RESET;
    rp_mode       = RP_NULL;
    rp_seq        = '0;
    rp_beat       = '0;
    rp_tags       = '0;
    cred_field    = '0;
    next_cred     = cred_field_t'($urandom);
    wr_valid      = '0;
    wr_count      = '0;
    wr_slots      = '0;
    wr_end        = '0;
    rx_word       = '0;
    rx_marker     = '0;
    rx_valid      = '1;
    rx_pm_idle    = 1'b0;
    hold          = 1'b0;
    repeat (8) @(negedge clk);
    rst_n   = 1'b1;

    // Training blocks, then flits
    pattern = PAT_TBLOCK;
    state   = LT_PARAM;
    repeat (40) @(negedge clk);
    running = 1'b1;
    writing = 1'b1;
    pattern = PAT_FLIT;
    state   = LT_ACTIVE;

    repeat (cycles / 5) @(negedge clk);
    window_start = cycle;
    window_slots = delivered[0] + delivered[1] + delivered[2];
    for (int p = 0; p < NUM_PROTOCOLS; p++) window_chunks[p] = taken_chunks[p];
    for (int unsigned c = 0; c < cycles - cycles / 5; c++) begin
      @(negedge clk);
      if (c == retrain_at) retrain();
      if (sweep_done < sweep_retrains + sweep_clears && c % 400 == 200) sweep_step();
      if (idle_every != 0) begin
        idle_now = (c % idle_every) >= idle_every - idle_len;
        writing  = !idle_now;
        if (!idle_now) last_killed = 1'b0;
      end
      if (idle_rounds != 0 && idle_rounds_done < idle_rounds &&
          c % ((cycles - cycles / 5) / idle_rounds) == 100) begin
        idle_round();
      end
      if (jump_fire && (retrain_on_jump || retrain_on_nak)) begin
        // Retrain while accepted flits drain, all of which must leave
        jump_fire = 1'b0;
        if (verbose) $display("%0d: retrain with %0d chunks to release", cycle, exp_chunk_q.size());
        pattern = PAT_TBLOCK;
        state   = LT_RETRAIN;
        repeat (150) @(negedge clk);
        if (exp_chunk_q.size() != 0)
          fail($sformatf("%0d accepted chunks not released during the retrain", exp_chunk_q.size()
               ));
        if (release_busy) fail("release still busy after the retrain");
        state   = LT_PARAM;
        pattern = PAT_FLIT;
        if (retrain_on_nak) begin
          sender_hold = 1'b1;
        end else begin
          replay_on  = 1'b1;
          replay_idx = 0;
          gap_due    = gap_null;
        end
        repeat (30) @(negedge clk);
        state       = LT_ACTIVE;
        first_armed = kill_first;
        disruptions++;
        if (retrain_on_nak) begin
          // The replay starts on the return to the active state
          sender_hold = 1'b0;
          replay_on   = 1'b1;
          replay_idx  = 0;
          gap_due     = gap_null;
        end
      end
      if (jump_fire && down_on_jump) begin
        // Link down while accepted flits drain: the clear waits for them
        int unsigned waited;
        jump_fire = 1'b0;
        if (verbose)
          $display("%0d: link down with %0d chunks to release", cycle, exp_chunk_q.size());
        if (!release_busy) fail("release not busy with accepted flits");
        pattern = PAT_TBLOCK;
        state   = LT_RESET;
        waited  = 0;
        while (release_busy && waited < 200) begin
          @(negedge clk);
          waited++;
        end
        if (waited > 130)
          fail($sformatf("release took %0d cycles after the link went down", waited));
        if (exp_chunk_q.size() != 0)
          fail($sformatf("%0d accepted chunks lost at the link-down", exp_chunk_q.size()));
        link_clear = 1'b1;
        @(negedge clk);
        link_clear = 1'b0;
        state      = LT_PARAM;
        repeat (40) @(negedge clk);
        pattern = PAT_FLIT;
        state   = LT_ACTIVE;
        disruptions++;
      end
      if (c == clear_at) begin
        link_clear = 1'b1;
        @(negedge clk);
        link_clear = 1'b0;
        disruptions++;
      end
      if (c == reset_at) begin
        rst_n = 1'b0;
        repeat (6) @(negedge clk);
        rst_n = 1'b1;
        disruptions++;
      end
    end
    begin
      longint unsigned span;
      longint unsigned slots;
      longint unsigned total;
      real             eff;
      span  = cycle - window_start;
      slots = delivered[0] + delivered[1] + delivered[2] - window_slots;
      eff   = 100.0 * real'(slots) / (real'(span) / real'(cycles_per_flit()) * 15.0);
      $display("RESULT slot efficiency %0.2f %% over %0d cycles", eff, span);
      if (min_eff != 0 && eff < real'(min_eff))
        fail($sformatf("slot efficiency %0.2f %% below %0d %%", eff, min_eff));
      total = 0;
      for (int p = 0; p < NUM_PROTOCOLS; p++) total += taken_chunks[p] - window_chunks[p];
      for (int p = 0; p < NUM_PROTOCOLS; p++) begin
        real share;
        real want;
        share = 100.0 * real'(taken_chunks[p] - window_chunks[p]) / real'(total);
        want  = 100.0 * real'(weight[p] == 0 ? 1 : weight[p])
              / real'((weight[0] == 0 ? 1 : weight[0]) + (weight[1] == 0 ? 1 : weight[1])
                      + (weight[2] == 0 ? 1 : weight[2]));
        $display("RESULT protocol %0d chunk share %0.1f %% (weights give %0.1f %%)", p, share,
                 want);
        if (share_tol != 0 && (share > want + share_tol || share < want - share_tol)) begin
          fail($sformatf("protocol %0d share %0.1f %%, weights give %0.1f %%", p, share, want));
        end
      end
    end

    // Drain
    writing = 1'b0;
    wr_pct  = '{100, 100, 100};
    begin
      longint unsigned limit;
      limit = cycle + 20_000;
      while (cycle < limit && (rx_ptr[0] != written[0].size() || rx_ptr[1] != written[1].size()
                               || rx_ptr[2] != written[2].size() || src_slot[0].size() != 0
                               || src_slot[1].size() != 0 || src_slot[2].size() != 0)) begin
        @(negedge clk);
      end
    end
    repeat (50) @(negedge clk);

    // Tail fault, with the test ending in the cycle that judges it
    if (tail_fault != TAIL_NONE) begin
      longint unsigned judged;
      longint unsigned limit;
      judged     = exp_crc_err + exp_proto_err + exp_marker_miss;
      limit      = cycle + 4 * MARKER_INTERVAL * cycles_per_flit();
      tail_armed = 1'b1;
      while (exp_crc_err + exp_proto_err + exp_marker_miss == judged && cycle < limit) begin
        @(negedge clk);
      end
      if (exp_crc_err + exp_proto_err + exp_marker_miss == judged) fail("tail fault never judged");
    end

    // The checks sample an event of the receiver one edge after the model
    // judged its flit or marker, so the counts are compared only after an
    // edge that judged nothing.
    while (judged_at == cycle) @(negedge clk);

    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      if (rx_ptr[p] != written[p].size()) begin
        fail($sformatf("protocol %0d delivered %0d of %0d slots", p, rx_ptr[p], written[p].size()));
      end
    end
    if (exp_chunk_q.size() != 0) fail($sformatf("%0d chunks never dispatched", exp_chunk_q.size()));
    if (obs_crc_err != exp_crc_err)
      fail($sformatf("%0d CRC errors reported, %0d injected", obs_crc_err, exp_crc_err));
    if (obs_proto_err != exp_proto_err) begin
      fail($sformatf("%0d protocol errors reported, %0d forged", obs_proto_err, exp_proto_err));
    end
    if ($test$plusargs("expect_proto_err") && obs_proto_err == 0) fail("no protocol error seen");
    if (obs_marker_miss != exp_marker_miss) begin
      fail($sformatf("%0d marker misses reported, %0d injected", obs_marker_miss, exp_marker_miss));
    end
    if ($test$plusargs("expect_burst") && !burst_prev) fail("no CRC burst seen");
    if ($test$plusargs("expect_lock") && !lock_prev) fail("no lost lock seen");
    if ($test$plusargs("expect_marker_miss") && obs_marker_miss == 0) fail("no marker miss seen");
    if ($test$plusargs("expect_nak") && naks == 0) fail("no NAK seen");
    if ($test$plusargs("expect_duplicate") && duplicates == 0) fail("no duplicate flit seen");
    if ($test$plusargs("expect_resend") && nak_resends == 0) fail("no NAK resent by the timer");
    if ((retrain_on_jump || down_on_jump) && !jump_done) fail("no backlog for the disruption");
    if (obs_fallback != exp_fallback)
      fail($sformatf("%0d fallbacks reported, %0d expected", obs_fallback, exp_fallback));
    if ($test$plusargs("expect_fallback") && exp_fallback == 0) fail("no fallback seen");
    if ($test$plusargs("expect_sel_nak") && sel_naks == 0) fail("no selective NAK seen");
    if ($test$plusargs("expect_null_hole") && null_holes == 0) fail("no hole found by a null flit");
    if ($test$plusargs("expect_held_dup") && held_duplicates == 0)
      fail("no duplicate of a held flit");
    if ($test$plusargs("expect_kill") && kills == 0) fail("no flit corrupted on purpose");
    if (max_sel_naks >= 0 && sel_naks > longint'(max_sel_naks))
      fail($sformatf("%0d selective NAKs sent, the rules allow %0d", sel_naks, max_sel_naks));
    if (min_sel_naks >= 0 && sel_naks < longint'(min_sel_naks))
      fail($sformatf("%0d selective NAKs sent, the rules call for %0d", sel_naks, min_sel_naks));
    if ($test$plusargs("expect_timer_nak") && timer_naks == 0)
      fail("no selective NAK sent by the timer");
    if (stall_at >= 0 && !stall_done) fail("the sender never left its stall");
    if ($test$plusargs("expect_dropped_nak") && dropped_sel_naks == 0)
      fail("no selective NAK dropped because its hole closed");
    if (idle_rounds != 0) begin
      if (idle_rounds_done != idle_rounds)
        fail($sformatf("%0d of %0d idle rounds", idle_rounds_done, idle_rounds));
      if (exits_seen != idle_rounds_done)
        fail($sformatf("%0d exit markers for %0d idle rounds", exits_seen, idle_rounds_done));
      if (idle_flits_sent != PM_IDLE_FLITS * idle_rounds_done)
        fail($sformatf("%0d IDLE flits for %0d idle rounds", idle_flits_sent, idle_rounds_done));
      if (reframes != idle_rounds_done)
        fail($sformatf("receiver framed %0d times after %0d exits", reframes, idle_rounds_done));
      if (rx_idle_by_flit + rx_idle_by_invalid != idle_rounds_done)
        fail($sformatf(
             "receiver entered idle %0d times by IDLE flit, %0d by invalid lanes, in %0d rounds",
             rx_idle_by_flit,
             rx_idle_by_invalid,
             idle_rounds_done
             ));
      if (idle_lose < PM_IDLE_FLITS && rx_idle_by_invalid != 0)
        fail("receiver entered idle on invalid lanes with an IDLE flit received");
      if (idle_lose >= PM_IDLE_FLITS && rx_idle_by_flit != 0)
        fail("receiver entered idle on an IDLE flit that was corrupted");
    end
    if ($test$plusargs("expect_dead") && dead_flits == 0) fail("no flit without a valid word");
    if ($test$plusargs("expect_part") && part_flits == 0) fail("no flit with some invalid words");
    if ($test$plusargs("expect_forged_idle") && forged_idle == 0) fail("no data flit marked idle");
    if ($test$plusargs("expect_dup_owed") && dup_owed == 0) fail("no duplicate made an ack owed");
    if ($test$plusargs("expect_null_gap") && null_gaps == 0) fail("no gap shown by a null flit");
    if ($test$plusargs("expect_null_close") && null_closes == 0)
      fail("no episode closed by a null flit");
    begin
      int max_naks;
      if ($value$plusargs("max_naks=%d", max_naks) && naks > longint'(max_naks))
        fail($sformatf("%0d NAKs sent, the rules allow %0d", naks, max_naks));
    end
    if (sweep_done != sweep_retrains + sweep_clears)
      fail($sformatf(
           "%0d of %0d disruptions at beat offsets", sweep_done, sweep_retrains + sweep_clears));
    for (int unsigned o = 0; o < cycles_per_flit(); o++) begin
      if (sweep_retrains >= cycles_per_flit() && retrain_hits[o] == 0)
        fail($sformatf("no retrain at beat offset %0d", o));
      if (sweep_clears >= cycles_per_flit() && clear_hits[o] == 0)
        fail($sformatf("no link clear at beat offset %0d", o));
    end
    if ($test$plusargs("expect_hold_flits")) begin
      if (hold_set_data == 0 || hold_set_null == 0)
        fail("partner HOLD not set by both a data and a null flit");
      if (hold_clr_data == 0 || hold_clr_null == 0)
        fail("partner HOLD not cleared by both a data and a null flit");
      if (hold_kept_by_error == 0) fail("no corrupted flit with the partner HOLD set");
    end
    if ($test$plusargs("expect_hold_idle") && hold_clr_idle == 0)
      fail("partner HOLD never cleared by an IDLE flit");
    if ($test$plusargs("expect_hold_state") && hold_clr_state == 0)
      fail("partner HOLD never cleared by leaving the active state");
    if ($test$plusargs("expect_hold_clear") && hold_clr_link == 0)
      fail("partner HOLD never cleared by a link clear");
    $display(
        "RESULT partner HOLD set by data %0d null %0d, cleared by data %0d null %0d IDLE %0d state %0d link clear %0d, kept over errors %0d",
        hold_set_data, hold_set_null, hold_clr_data, hold_clr_null, hold_clr_idle, hold_clr_state,
        hold_clr_link, hold_kept_by_error);
    if ((retrain_at != '1 || clear_at != '1 || reset_at != '1) && disruptions == 0) begin
      fail("disruption never happened");
    end
    $display("RESULT crc burst %0b, lost lock %0b, marker misses %0d, protocol errors %0d",
             burst_prev, lock_prev, obs_marker_miss, obs_proto_err);
    if (max_latency != 0 && worst_latency > max_latency) begin
      fail($sformatf("AXI slot latency %0d cycles, limit %0d", worst_latency, max_latency));
    end

    $display(
        "RESULT flits %0d data %0d accepted %0d crc errors %0d naks %0d (%0d by timer) replays %0d markers %0d",
        flits_sent, data_flits, accepted, obs_crc_err, naks, nak_resends, replays, markers_seen);
    $display(
        "RESULT slots delivered %0d %0d %0d, duplicates %0d, worst AXI latency %0d, checks %0d",
        delivered[0], delivered[1], delivered[2], duplicates, worst_latency, checks);
    $display(
        "RESULT idle rounds %0d, IDLE flits %0d, receive idle by flit %0d by invalid lanes %0d, reframes %0d, dropped in idle %0d",
        idle_rounds_done, idle_flits_sent, rx_idle_by_flit, rx_idle_by_invalid, reframes,
        idle_dropped);
    $display(
        "RESULT flits without a valid word %0d, with some invalid words %0d, duplicates owing an ack %0d, null gaps %0d, null closes %0d, NAKs to an idle sender %0d",
        dead_flits, part_flits, dup_owed, null_gaps, null_closes, naks_idle_sender);
    if (sel_mode) begin
      $display(
          "RESULT selective: held %0d advanced %0d held duplicates %0d sel naks %0d (%0d dropped) retransmissions %0d null holes %0d fallbacks %0d kills %0d",
          held_flits, advances, held_duplicates, sel_naks, dropped_sel_naks, retransmissions,
          null_holes, exp_fallback, kills);
      $display("RESULT selective NAKs owed by holes %0d, sent by the timer %0d", owed_naks,
               timer_naks);
    end
    $display(
        "RESULT FEC %0b: single %0d burst %0d double %0d parity lane %0d parity invalid %0d forced %0d, counted corrected %0d uncorrectable %0d lane bytes %0d, miscorrected %0d, bad flits %0d, count checks %0d (%0d cycles not predicted)",
        fec, fec_err_cycles[FEC_SINGLE], fec_err_cycles[FEC_BURST], fec_err_cycles[FEC_DOUBLE],
        fec_err_cycles[FEC_PARITY], fec_err_cycles[FEC_NO_PARITY], fec_err_cycles[FEC_FORCED],
        fec_obs_corrected, fec_obs_uncorrectable, fec_obs_lane_bytes, fec_miscorrected,
        fec_bad_flits, fec_cnt_checks, fec_unknown);
    if ($test$plusargs("expect_fec_corrected") && fec_obs_corrected == 0)
      fail("no corrected codeword counted");
    if ($test$plusargs("expect_fec_uncorrectable") && fec_obs_uncorrectable == 0)
      fail("no uncorrectable codeword counted");
    if (fec && fec_cnt_checks == 0) fail("FEC counts never checked");
    if (errors == 0 && checks > 0 && accepted > 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
