// ============================================================================
// tb_hsd_replay.sv : replay unit against a lossy link model
// ============================================================================

`define CHECK(cond, text) \
  begin \
    check_count++; \
    if (!(cond)) fail($sformatf text); \
  end

module tb_hsd_replay #(
    parameter int NUM_MODULES = 1
);
  import hsd_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int WATCHDOG = 400_000;
  localparam int WINDOW = REPLAY_FLITS * NUM_MODULES;
  localparam int NAK_TIMEOUT = 256;
  localparam int TIMEOUT_BURST = 4;
  localparam int NAK_LATENCY = 3;
  localparam int REORDER = REORDER_FLITS * NUM_MODULES;
  localparam int TRANSFERS = BEATS_PER_FLIT / NUM_MODULES;

  typedef logic [$clog2(TRANSFERS)-1:0] transfer_idx_t;

  int unsigned                          error_count;
  int unsigned                          check_count;
  longint                               cyc;

  // Plusargs
  bit                                   half;
  bit                                   quarter;
  int                                   flits;
  int                                   fwd_err;
  int                                   rev_err;
  int                                   latency;
  int                                   timeout_cycles;
  int                                   data_pct;
  string                                scenario;
  bit                                   sel_mode;
  bit                                   trace;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                                 clk;
  logic                                 rst_n;
  logic                                 link_clear;
  logic                                 link_active;
  logic                                 replay_all;
  logic          [                11:0] timeout;
  replay_mode_e                         mode;
  seq_t                                 seq;
  beat_t         [     NUM_MODULES-1:0] rd_beat;
  flit_tags_t                           rd_tags;
  logic                                 beat_pre;
  transfer_idx_t                        beat_pre_idx;
  logic                                 new_beat_valid;
  transfer_idx_t                        new_beat_idx;
  beat_t         [     NUM_MODULES-1:0] new_beat;
  logic                                 new_flit_end;
  logic                                 new_flit_data;
  flit_tags_t                           new_flit_tags;
  logic                                 hdr_valid;
  logic                                 hdr_ack_valid;
  seq_t                                 hdr_ack;
  logic                                 hdr_nak;
  logic                                 timeout_burst;
  logic                                 evt_nak_rcvd;
  logic                                 evt_replay;
  logic                                 evt_timeout;
  logic                                 hdr_sel;
  logic                                 unacked_valid;
  logic          [$clog2(WINDOW+1)-1:0] unacked_count;
  logic                                 evt_sel_nak_rcvd;
  logic                                 evt_retransmit;
  logic                                 pm_hold;
  logic                                 pm_busy;

  initial clk = 1'b0;
  always #1 clk = !clk;

  hsd_replay #(
      .NUM_MODULES(NUM_MODULES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_link_clear      (link_clear),
      .i_link_active     (link_active),
      .i_replay_all      (replay_all),
      .i_timeout         (timeout),
      .o_mode            (mode),
      .o_seq             (seq),
      .o_beat            (rd_beat),
      .o_tags            (rd_tags),
      .i_beat_pre        (beat_pre),
      .i_beat_pre_idx    (beat_pre_idx),
      .i_new_beat_valid  (new_beat_valid),
      .i_new_beat_idx    (new_beat_idx),
      .i_new_beat        (new_beat),
      .i_new_flit_end    (new_flit_end),
      .i_new_flit_data   (new_flit_data),
      .i_new_flit_tags   (new_flit_tags),
      .i_hdr_valid       (hdr_valid),
      .i_hdr_ack_valid   (hdr_ack_valid),
      .i_hdr_ack         (hdr_ack),
      .i_hdr_nak         (hdr_nak),
      .o_timeout_burst   (timeout_burst),
      .o_evt_nak_rcvd    (evt_nak_rcvd),
      .o_evt_replay      (evt_replay),
      .o_evt_timeout     (evt_timeout),
      .i_sel_mode        (sel_mode),
      .i_hdr_sel         (hdr_sel),
      .o_unacked_valid   (unacked_valid),
      .o_unacked_count   (unacked_count),
      .o_evt_sel_nak_rcvd(evt_sel_nak_rcvd),
      .o_evt_retransmit  (evt_retransmit),
      .i_pm_hold         (pm_hold),
      .o_pm_busy         (pm_busy)
  );

  function automatic void fail(input string text);
    error_count++;
    $error("cycle %0d: %s", cyc, text);
  endfunction

  // --------------------------------------------------------------------------
  // Flit records
  // --------------------------------------------------------------------------
  typedef beat_t [BEATS_PER_FLIT-1:0] flit_beats_t;

  typedef struct {
    longint      due;
    bit          good;
    bit          is_data;
    seq_t        seq;
    flit_beats_t beats;
    flit_tags_t  tags;
  } fwd_flit_t;

  typedef struct {
    longint due;
    bit     ack_valid;
    seq_t   ack;
    bit     nak;
    bit     sel;
  } rev_hdr_t;

  // Reference payload of every data flit, by position since the last clear
  flit_beats_t  ref_beat                                [int];
  flit_tags_t   ref_tags                                [int];

  // --------------------------------------------------------------------------
  // Environment state
  // --------------------------------------------------------------------------
  int           sent_abs;  // data flits numbered so far
  int           data_limit;  // data flits to offer
  int           step_cycles;
  int           pre_wait;
  int           pre_next_idx;
  bit           tx_enable;
  bit           tx_align;
  bit           tx_stop;

  // Current flit at the transmitter
  replay_mode_e cur_mode;
  seq_t         cur_seq;
  bit           cur_data;
  int           cur_abs;
  flit_beats_t  cur_beats;
  flit_tags_t   cur_tags;
  bit           rd_pending;
  int           rd_idx;

  // Previous flit start, for the replay order rules
  replay_mode_e prev_mode;
  bit           evt_replay_seen;
  bit           first_flit;

  // Window model, acks applied as the DUT does
  seq_t         mb;
  int           max_count;
  int           full_nulls;
  longint       ack_due                                 [$];
  seq_t         ack_val                                 [$];
  longint       trig_due                                [$];

  // Timer model
  longint       quiet_since;
  int           quiet_wait;
  int           consec_timeouts;
  int           timeouts_seen;
  int           bursts_seen;
  int           replays_seen;
  int           naks_seen;
  int           naks_in_replay;
  int           wrap_replays;
  bit           replay_wrapped;
  int           naks_after_wrap;
  int           overtakes;
  bit           replaying;

  // Channels
  fwd_flit_t    fwd_q                                   [$];
  rev_hdr_t     rev_q                                   [$];
  longint       blackout_start;
  longint       blackout_end;
  int           corrupt_abs;
  int           corrupt_replay_k;
  int           replay_run;

  // Receiver
  int           rx_abs;
  bit           rx_episode;
  bit           rx_nak_owed;
  int           rx_nak_timer;
  int           rx_phase;
  int           delivered;

  // Selective receiver: held flits by position, the open NAK and the fallback
  fwd_flit_t    rx_held                                 [int];
  bit           rx_nak_sel;
  bit           rx_sel_open;
  int           rx_sel_for;
  bit           rx_fallback;
  int           rx_fallback_abs;
  bit           dup_sel_nak;
  bit           dup_pending;
  rev_hdr_t     dup_hdr;
  bit           sel_hold;

  // Retransmission queue model and its timing
  bit           q_valid;
  seq_t         q_seq;
  bit           gbn_start_prev;
  bit           gbn_running;
  bit           gbn_active;
  bit           gbn_first;
  seq_t         gbn_next;
  seq_t         gbn_prev_seq;
  longint       flush_cyc;
  longint       sel_push_due                            [$];
  seq_t         sel_push_seq                            [$];
  longint       retx_evt_due;
  longint       unack_due;
  int           unack_expect;
  int           sent_before1;
  int           sent_before2;
  bit           dut_new_open;

  // Selective statistics
  int           retransmits;
  int           sel_naks;
  int           sel_queued;
  int           sel_ignored;
  int           sel_dups;
  int           sel_in_gbn;
  int           timeouts_in_sel;
  int           fallbacks;
  int           first_naks;
  int           retx_wrap;
  int           unack_checks;
  int           unack_max;
  int           forged;
  bit           fwd_drop;
  int           null_max_ahead;
  seq_t         last_ack;

  // Idle hold and busy: the replay pointer and the requests as the unit
  // sees them in each cycle
  bit           hold_rand;
  int           hold_pct;
  bit           hold_prev;
  int           hold_nulls;
  int           hold_left;
  seq_t         m_rp;
  bit           m_start_now;
  bit           m_take_now;
  longint       nak_due                                 [$];
  int           naks_nothing_out;
  int           busy_cycles;
  int           busy_in_hold;
  int           replays_in_hold;
  int           timeouts_in_hold;

  function automatic int abs_of(input seq_t s);
    return sent_abs - int'(seq_t'(seq_t'(sent_abs) - s));
  endfunction

  function automatic int seq_dist(input seq_t from_seq, input seq_t to_seq);
    return int'(seq_t'(to_seq - from_seq));
  endfunction

  function automatic int window_count();
    return seq_dist(mb, seq_t'(sent_abs));
  endfunction

  function automatic beat_t random_beat();
    beat_t b;
    for (int w = 0; w < BEAT_W / 32; w++) b[w*32+:32] = $urandom();
    return b;
  endfunction

  // Models back to the state after a link clear
  task automatic clear_models();
    sent_abs        = 0;
    pre_wait        = 0;
    pre_next_idx    = 0;
    cur_mode        = RP_NULL;
    rd_pending      = 0;
    prev_mode       = RP_NULL;
    evt_replay_seen = 0;
    first_flit      = 1;
    mb              = '0;
    ack_due.delete();
    ack_val.delete();
    trig_due.delete();
    quiet_since     = cyc;
    quiet_wait      = timeout_cycles + 3;
    consec_timeouts = 0;
    replaying       = 0;
    fwd_q.delete();
    rev_q.delete();
    rx_abs       = 0;
    rx_episode   = 0;
    rx_nak_owed  = 0;
    rx_nak_timer = 0;
    ref_beat.delete();
    ref_tags.delete();
    rx_held.delete();
    rx_nak_sel      = 0;
    rx_sel_open     = 0;
    rx_sel_for      = 0;
    rx_fallback     = 0;
    rx_fallback_abs = 0;
    q_valid         = 0;
    q_seq           = '0;
    gbn_start_prev  = 0;
    gbn_running     = 0;
    gbn_active      = 0;
    gbn_first       = 0;
    gbn_next        = '0;
    gbn_prev_seq    = '0;
    flush_cyc       = -1;
    sel_push_due.delete();
    sel_push_seq.delete();
    retx_evt_due = -1;
    sent_before1 = 0;
    sent_before2 = 0;
    m_rp         = '0;
    m_start_now  = 0;
    m_take_now   = 0;
    hold_prev    = 0;
    nak_due.delete();
  endtask

  // --------------------------------------------------------------------------
  // Flit start checks
  // --------------------------------------------------------------------------
  task automatic flit_start_check(input replay_mode_e m, input seq_t s);
    bit   trig;
    bit   expect_gap;
    bit   expect_retx;
    seq_t cand;

    if (trace)
      $display(
          "%0d: flit %s %0d, base %0d, outstanding %0d, queued %0b %0d",
          cyc,
          m.name(),
          s,
          mb,
          window_count(),
          q_valid,
          q_seq
      );

    // A trigger that took effect forces the gap flit
    trig = 0;
    while (trig_due.size() > 0 && trig_due[0] <= cyc) begin
      void'(trig_due.pop_front());
      trig = 1;
    end
    if (trig)
      `CHECK(m == RP_NULL, ("flit after a replay trigger is %s, not the gap null", m.name()))

    // Reset and link clear drop any replay request
    if (first_flit) `CHECK(m == RP_NEW, ("first flit after a clear is %s, not new", m.name()))
    first_flit = 0;

    // Go-back-N replay pointer, moved on by acks that overtake it
    if (gbn_start_prev && window_count() > 0) begin
      gbn_active = 1;
      gbn_first  = 1;
      gbn_next   = mb;
    end
    gbn_start_prev = 0;
    cand = gbn_next;
    if (gbn_active && seq_dist(mb, cand) > window_count()) begin
      cand = mb;
      if (m == RP_REPLAY && s == cand) overtakes++;
    end
    if (gbn_active && cand == seq_t'(sent_abs)) gbn_active = 0;
    gbn_running = gbn_active;

    // Idle hold in the decision cycle: a null flit, on which a requested
    // replay may still start. A queued retransmission waits.
    if (hold_prev) begin
      `CHECK(m == RP_NULL, ("flit %s %0d decided during the idle hold", m.name(), s))
      `CHECK(s == seq_t'(sent_abs),
             ("null flit in the hold shows %0d, next new is %0d", s, seq_t'(sent_abs)))
      hold_nulls++;
      if (trig) begin
        q_valid        = 0;
        flush_cyc      = cyc;
        gbn_active     = 0;
        gbn_start_prev = 1;
        m_start_now    = 1;
        replays_in_hold++;
      end else if (q_valid && seq_dist(mb, q_seq) >= window_count()) begin
        q_valid = 0;
      end
      prev_mode = m;
      return;
    end

    // Queued retransmission: ahead of replay and new flits, and behind a null
    // flit when the flit before was new. One freed by an ack is dropped.
    expect_gap  = 0;
    expect_retx = 0;
    if (trig) begin
      q_valid    = 0;
      flush_cyc  = cyc;
      gbn_active = 0;
    end else if (q_valid) begin
      if (seq_dist(mb, q_seq) >= window_count()) q_valid = 0;
      else if (prev_mode == RP_NEW) expect_gap = 1;
      else expect_retx = 1;
    end
    if (expect_gap)
      `CHECK(m == RP_NULL, ("flit after a new flit with a retransmission queued is %s", m.name()))

    if (expect_retx) begin
      `CHECK(m == RP_REPLAY && s == q_seq,
             ("flit is %s %0d, expected the retransmission of %0d", m.name(), s, q_seq))
      if (m == RP_REPLAY && s == q_seq) begin
        retransmits++;
        if (s >= 8'hF8) retx_wrap++;
        retx_evt_due = cyc + 1;
        q_valid      = 0;
        prev_mode    = m;
        return;
      end
    end

    case (m)
      RP_REPLAY: begin
        `CHECK(prev_mode != RP_NEW, ("replay flit directly after a new flit"))
        `CHECK(gbn_active, ("replay flit %0d with no replay running", s))
        `CHECK(s == cand, ("replay continues at %0d, expected %0d", s, cand))
        if (gbn_first) begin
          `CHECK(evt_replay_seen, ("replay started without its event"))
          evt_replay_seen = 0;
          gbn_first       = 0;
          replay_wrapped  = 0;
        end
        if (s == 8'h00 && gbn_prev_seq == 8'hFF) begin
          wrap_replays++;
          replay_wrapped = 1;
        end
        `CHECK(seq_dist(mb, s) < window_count(),
               ("replay of %0d outside the window %0d+%0d", s, mb, window_count()))
        gbn_prev_seq = s;
        gbn_next     = s + 1'b1;
        replaying    = 1;
        m_take_now   = 1;
      end
      RP_NEW: begin
        `CHECK(s == seq_t'(sent_abs), ("new flit numbered %0d, expected %0d", s, seq_t'(sent_abs)))
        `CHECK(window_count() < WINDOW, ("new flit with %0d flits outstanding", window_count()))
        `CHECK(!gbn_running,
               ("new flit before the replay caught up (at %0d of %0d)", cand, seq_t'(sent_abs)))
        replaying = 0;
      end
      default: begin
        // A null flit shows the number of the next new data flit
        `CHECK(s == seq_t'(sent_abs), ("null flit shows %0d, next new is %0d", s, seq_t'(sent_abs)))
        if (window_count() >= WINDOW) full_nulls++;

        // Only a request or a full window gives a null flit. A new flit that
        // ends in this start cycle counts as data, whatever it carried.
        `CHECK(trig || expect_gap || window_count() + (prev_mode == RP_NEW ? 1 : 0) >= WINDOW,
               ("null flit without a request, %0d flits outstanding", window_count()))
        if (trig) begin
          gbn_start_prev = 1;
          m_start_now    = 1;
        end
      end
    endcase
    prev_mode = m;
  endtask

  // --------------------------------------------------------------------------
  // Receiver model
  // --------------------------------------------------------------------------
  task automatic deliver(input fwd_flit_t f, input int a);
    `CHECK(ref_beat.exists(a), ("flit %0d delivered before it was sent", a))
    if (ref_beat.exists(a)) begin
      for (int k = 0; k < BEATS_PER_FLIT; k++) begin
        `CHECK(f.beats[k] === ref_beat[a][k], ("flit %0d beat %0d payload differs", a, k))
      end
      `CHECK(f.tags === ref_tags[a], ("flit %0d tags differ", a))
    end
    delivered++;
  endtask

  // Go-back-N receive rules, also used after a fallback
  task automatic rx_flit_gbn(input fwd_flit_t f);
    bit error;
    error = 0;
    if (!f.good) begin
      error = 1;
    end else if (f.is_data) begin
      if (f.seq == seq_t'(rx_abs)) begin
        deliver(f, rx_abs);
        rx_abs++;
        rx_episode = 0;
        if (rx_fallback && rx_abs > rx_fallback_abs) rx_fallback = 0;
      end else if (seq_dist(seq_t'(rx_abs), f.seq) < 128) begin
        error = 1;
      end
    end else if (f.seq == seq_t'(rx_abs)) begin
      // A null flit that names E shows that nothing is missing
      rx_episode   = 0;
      rx_nak_owed  = 0;
      rx_nak_timer = 0;
    end else begin
      `CHECK(seq_dist(seq_t'(rx_abs), f.seq) <= WINDOW,
             ("null flit names %0d, %0d above E", f.seq, seq_dist(seq_t'(rx_abs), f.seq)))
      if (seq_dist(seq_t'(rx_abs), f.seq) > null_max_ahead)
        null_max_ahead = seq_dist(seq_t'(rx_abs), f.seq);
      error = 1;
    end
    if (error && !rx_episode) begin
      rx_episode   = 1;
      rx_nak_owed  = 1;
      rx_nak_sel   = 0;
      rx_nak_timer = NAK_TIMEOUT;
    end
  endtask

  // Only the lowest hole is NAKed, once per value of E until its timer expires
  task automatic sel_hole();
    if (!(rx_sel_open && rx_sel_for == rx_abs)) begin
      rx_sel_open  = 1;
      rx_sel_for   = rx_abs;
      rx_nak_owed  = 1;
      rx_nak_sel   = 1;
      rx_nak_timer = NAK_TIMEOUT;
    end
  endtask

  // Selective receive rules with a release that keeps up with acceptance
  task automatic rx_flit_sel(input fwd_flit_t f);
    int d;
    int a;
    if (!f.good) return;
    d = seq_dist(seq_t'(rx_abs), f.seq);
    if (!f.is_data) begin
      `CHECK(d <= WINDOW, ("null flit names %0d, %0d above E", f.seq, d))
      if (d <= WINDOW && d > null_max_ahead) null_max_ahead = d;
      if (d >= 1 && d <= WINDOW) sel_hole();
      return;
    end
    if (d >= 128) return;
    a = rx_abs + d;
    if (d >= REORDER) begin
      rx_held.delete();
      rx_fallback     = 1;
      rx_fallback_abs = a;
      rx_sel_open     = 0;
      rx_episode      = 1;
      rx_nak_owed     = 1;
      rx_nak_sel      = 0;
      rx_nak_timer    = NAK_TIMEOUT;
      fallbacks++;
      return;
    end
    if (d == 0) begin
      deliver(f, rx_abs);
      rx_abs++;
      while (rx_held.exists(
          rx_abs
      )) begin
        deliver(rx_held[rx_abs], rx_abs);
        rx_held.delete(rx_abs);
        rx_abs++;
      end
      if (rx_sel_open && rx_abs > rx_sel_for) begin
        rx_sel_open  = 0;
        rx_nak_timer = 0;
      end
      if (rx_held.num() > 0) sel_hole();
    end else if (!rx_held.exists(a)) begin
      rx_held[a] = f;
      sel_hole();
    end
  endtask

  task automatic rx_flit(input fwd_flit_t f);
    if (sel_mode && !rx_fallback) rx_flit_sel(f);
    else rx_flit_gbn(f);
  endtask

  // --------------------------------------------------------------------------
  // Cycle model
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cyc = cyc + 1;

    // Outstanding count one cycle after a link clear. Outputs are known from
    // the second cycle on, after the first reset edge.
    if (cyc > 2) begin
      if (unacked_valid) begin
        `CHECK(unack_due == cyc, ("unacknowledged count without a link clear"))
        `CHECK(int'(unacked_count) == unack_expect,
               ("unacknowledged count %0d at the clear, expected %0d", unacked_count, unack_expect))
        unack_checks++;
        if (unack_expect > unack_max) unack_max = unack_expect;
      end else begin
        `CHECK(unack_due != cyc, ("no unacknowledged count after a link clear"))
      end

      // Retransmission event one cycle after its flit start
      `CHECK(evt_retransmit == (retx_evt_due == cyc),
             ("retransmission event %0b, expected %0b", evt_retransmit, retx_evt_due == cyc))
    end

    // The window count of the DUT lags the model by two cycles
    sent_before2 = sent_before1;
    sent_before1 = sent_abs;

    if (!rst_n || link_clear) begin
      if (rst_n) begin
        unack_expect = seq_dist(mb, seq_t'(sent_before2)) + int'(dut_new_open);
        unack_due    = cyc + 1;
      end
      dut_new_open = 1'b0;
      // The DUT clears at this edge, and so does the partner
      clear_models();
      tx_align = 1;
      beat_pre       <= 1'b0;
      new_beat_valid <= 1'b0;
      new_flit_end   <= 1'b0;
      hdr_valid      <= 1'b0;
      pm_hold        <= 1'b0;
      hold_left = 0;
    end else begin
      // A new flit is open in the DUT from its start until its end is sampled
      if (new_flit_end) dut_new_open = 1'b0;
      if (beat_pre && beat_pre_idx == '0 && mode == RP_NEW) dut_new_open = 1'b1;

      // Triggers that act on a flit start in this cycle
      if (evt_timeout) trig_due.push_back(cyc);
      if (replay_all) trig_due.push_back(cyc + 1);

      // Busy while a replay is requested, a retransmission queued or the
      // replay pointer short of the next number
      begin
        bit busy_exp;
        busy_exp = (trig_due.size() > 0 && trig_due[0] <= cyc) || q_valid ||
                   (m_rp != seq_t'(sent_before2));
        `CHECK(pm_busy == busy_exp,
               ("busy %0b, expected %0b (request %0b, queued %0b, pointer %0d of %0d)",
                                     pm_busy, busy_exp, trig_due.size() > 0 && trig_due[0] <= cyc,
                                     q_valid, m_rp, seq_t'(sent_before2)))
        if (busy_exp) busy_cycles++;
        if (busy_exp && pm_hold) busy_in_hold++;
      end
      m_start_now = 0;
      m_take_now  = 0;

      // Replay read data, one cycle after each read
      if (rd_pending) begin
        for (int b = 0; b < NUM_MODULES; b++) cur_beats[rd_idx*NUM_MODULES+b] = rd_beat[b];
        if (rd_idx == 0) cur_tags = rd_tags;
        if (rd_idx == TRANSFERS - 1) begin
          fwd_flit_t f;
          int a;
          a = abs_of(cur_seq);
          for (int k = 0; k < BEATS_PER_FLIT; k++) begin
            `CHECK(cur_beats[k] === ref_beat[a][k],
                   ("replayed flit %0d beat %0d differs", cur_seq, k))
          end
          `CHECK(cur_tags === ref_tags[a], ("replayed flit %0d tags differ", cur_seq))
          replay_run++;
          f.due = cyc + latency;
          f.good = !($urandom_range(999) < fwd_err) && !(replay_run == corrupt_replay_k) &&
              !fwd_drop;
          if (replay_run == corrupt_replay_k) corrupt_replay_k = -1;
          f.is_data = 1;
          f.seq     = cur_seq;
          f.beats   = cur_beats;
          f.tags    = cur_tags;
          fwd_q.push_back(f);
        end
        rd_pending = 0;
      end
      // Flit start
      if (beat_pre && beat_pre_idx == '0) begin
        flit_start_check(mode, seq);
        cur_mode = mode;
        cur_seq  = seq;
        cur_data = 0;
        if (mode == RP_NEW) begin
          cur_data = (sent_abs < data_limit) && ($urandom_range(99) < data_pct);
          for (int k = 0; k < BEATS_PER_FLIT; k++) cur_beats[k] = random_beat();
          for (int k = 0; k < BEATS_PER_FLIT; k++) cur_tags[k] = chunk_tag_e'($urandom_range(3));
          if (cur_tags == {BEATS_PER_FLIT{TAG_NONE}}) cur_tags[0] = TAG_AXI;
        end
      end

      if (beat_pre && cur_mode == RP_REPLAY) begin
        rd_pending = 1;
        rd_idx     = beat_pre_idx;
      end
      if (beat_pre && beat_pre_idx == '0 && cur_mode != RP_REPLAY) replay_run = 0;

      // Null flits can be corrupted too
      if (beat_pre && beat_pre_idx == transfer_idx_t'(TRANSFERS - 1) && cur_mode == RP_NULL) begin
        fwd_flit_t f;
        f.due     = cyc + latency;
        f.good    = !($urandom_range(999) < fwd_err) && !fwd_drop;
        f.is_data = 0;
        f.seq     = cur_seq;
        fwd_q.push_back(f);
      end

      // New flit beats, written one cycle after their beat request
      new_beat_valid <= 1'b0;
      new_flit_end   <= 1'b0;
      new_flit_data  <= 1'b0;
      if (beat_pre && cur_mode == RP_NEW) begin
        new_beat_valid <= 1'b1;
        new_beat_idx   <= beat_pre_idx;
        for (int b = 0; b < NUM_MODULES; b++) new_beat[b] <= cur_beats[beat_pre_idx*NUM_MODULES+b];
        if (beat_pre_idx == transfer_idx_t'(TRANSFERS - 1)) begin
          fwd_flit_t f;
          new_flit_end  <= 1'b1;
          new_flit_data <= cur_data;
          new_flit_tags <= cur_tags;
          f.due = cyc + 1 + latency;
          f.good = !($urandom_range(999) < fwd_err) && !(cur_data && sent_abs == corrupt_abs) &&
              !fwd_drop;
          f.is_data = cur_data;
          f.seq = cur_seq;
          f.beats = cur_beats;
          f.tags = cur_tags;
          fwd_q.push_back(f);
          if (cur_data) begin
            ref_beat[sent_abs] = cur_beats;
            ref_tags[sent_abs] = cur_tags;
            sent_abs++;
          end
        end
      end

      // Transmit beat requests
      beat_pre <= 1'b0;
      if (tx_align && (cyc % (TRANSFERS * step_cycles)) == 0) tx_align = 0;
      if (tx_enable && link_active && !tx_align && !(tx_stop && pre_next_idx == 0)) begin
        if (pre_wait == 0) begin
          beat_pre     <= 1'b1;
          beat_pre_idx <= transfer_idx_t'(pre_next_idx);
          pre_next_idx = (pre_next_idx + 1) % TRANSFERS;
          pre_wait     = step_cycles - 1;
        end else begin
          pre_wait--;
        end
      end

      // Acks take effect two cycles after their header
      begin
        seq_t base_before;
        bit   bump;
        base_before = mb;
        bump        = sent_before1 != sent_before2;
        while (ack_due.size() > 0 && ack_due[0] <= cyc) begin
          seq_t a;
          void'(ack_due.pop_front());
          a = ack_val.pop_front();
          if (seq_dist(mb, a) < window_count()) begin
            mb = a + 1'b1;
            quiet_since = cyc;
            // The DUT counts a new flit only from the cycle after its end. An
            // ack that frees every flit before it leaves the DUT window empty
            // for one cycle, and the timer restarts again there.
            quiet_wait = timeout_cycles + (mb == seq_t'(sent_before1) ? 2 : 1);
            consec_timeouts = 0;
          end
        end

        // Replay pointer of the next cycle
        if (m_start_now) m_rp = mb;
        else if (seq_dist(base_before, mb) > seq_dist(base_before, m_rp)) m_rp = mb;
        else if (m_take_now) m_rp = m_rp + 1'b1;
        else if (bump && m_rp == seq_t'(sent_before2)) m_rp = m_rp + 1'b1;

        // A go-back-N NAK asks for a replay. With nothing outstanding once its
        // own ack is applied, the request costs one null flit and starts none.
        while (nak_due.size() > 0 && nak_due[0] <= cyc) begin
          void'(nak_due.pop_front());
          trig_due.push_back(cyc + 1);
          if (mb == seq_t'(sent_before1)) naks_nothing_out++;
        end

        // A queued flit that an ack frees is dropped at once
        if (q_valid && seq_dist(mb, q_seq) >= window_count()) q_valid = 0;
      end
      max_count = (window_count() > max_count) ? window_count() : max_count;

      // Selective NAKs, checked after their own ack and after a retransmission
      // that started in this cycle
      while (sel_push_due.size() > 0 && sel_push_due[0] <= cyc) begin
        seq_t t;
        void'(sel_push_due.pop_front());
        t = sel_push_seq.pop_front();
        if (seq_dist(mb, t) < window_count() && flush_cyc != cyc) begin
          if (q_valid && q_seq == t) sel_dups++;
          q_valid = 1;
          q_seq   = t;
          sel_queued++;
        end else begin
          sel_ignored++;
        end
      end

      // Timer model
      // The timer counts from the cycle after its last reset, and the event
      // follows one cycle after it expires. The window model sees a new flit
      // two cycles ahead of the DUT.
      if (window_count() == 0 || !link_active) begin
        quiet_since = cyc;
        quiet_wait  = timeout_cycles + (link_active ? 3 : 2);
      end
      if (evt_timeout) begin
        timeouts_seen++;
        if (pm_hold) timeouts_in_hold++;
        if (q_valid || rx_sel_open || rx_held.num() > 0) timeouts_in_sel++;
        consec_timeouts++;
        `CHECK(
            cyc - quiet_since == quiet_wait,
            ("replay timeout after %0d quiet cycles, expected %0d", cyc - quiet_since, quiet_wait))
        `CHECK(timeout_burst == (consec_timeouts == TIMEOUT_BURST),
               ("timeout burst is %0d after %0d timeouts", timeout_burst, consec_timeouts))
        if (consec_timeouts == TIMEOUT_BURST) consec_timeouts = 0;
        quiet_since = cyc;
        quiet_wait  = timeout_cycles;
      end else begin
        `CHECK(!timeout_burst, ("timeout burst without a timeout"))
        if (timeout_cycles != 0 && cyc - quiet_since > quiet_wait) begin
          fail($sformatf("no replay timeout after %0d quiet cycles", cyc - quiet_since));
          quiet_since = cyc;
        end
      end
      if (timeout_burst) bursts_seen++;
      if (evt_replay) begin
        replays_seen++;
        evt_replay_seen = 1;
      end

      // Forward channel and receiver
      while (fwd_q.size() > 0 && fwd_q[0].due <= cyc) begin
        fwd_flit_t f;
        f = fwd_q.pop_front();
        rx_flit(f);
      end
      if (sel_mode && !rx_fallback) begin
        if (rx_sel_open && rx_nak_timer > 0) begin
          rx_nak_timer--;
          if (rx_nak_timer == 0) begin
            rx_nak_owed  = 1;
            rx_nak_sel   = 1;
            rx_nak_timer = NAK_TIMEOUT;
          end
        end
      end else if (rx_episode && rx_nak_timer > 0) begin
        rx_nak_timer--;
        if (rx_nak_timer == 0) begin
          rx_nak_owed  = 1;
          rx_nak_sel   = 0;
          rx_nak_timer = NAK_TIMEOUT;
        end
      end

      // Receiver sends one header per flit time
      if ((cyc % (TRANSFERS * step_cycles)) == rx_phase && link_active) begin
        rev_hdr_t h;
        h.due       = cyc + latency;
        h.ack_valid = (rx_abs > 0);
        h.ack       = (rx_abs > 0) ? seq_t'(rx_abs - 1) : '0;
        // A repeated selective NAK goes out in the next header with the same ack
        if (dup_pending) begin
          h           = dup_hdr;
          dup_pending = 0;
        end else begin
          h.nak       = rx_nak_owed;
          h.sel       = rx_nak_owed && rx_nak_sel;
          rx_nak_owed = 0;
          if (h.sel && dup_sel_nak) begin
            dup_hdr     = h;
            dup_pending = 1;
          end
        end
        h.due = cyc + latency;
        if (h.sel) sel_naks++;
        if (!($urandom_range(999) < rev_err) && !(cyc >= blackout_start && cyc < blackout_end))
          rev_q.push_back(h);
      end

      // Reverse channel into the DUT
      hdr_valid <= 1'b0;
      if (rev_q.size() > 0 && rev_q[0].due <= cyc && !(sel_hold && rev_q[0].sel)) begin
        rev_hdr_t h;
        h = rev_q.pop_front();
        if (trace)
          $display(
              "%0d: header ack %0b %0d nak %0b sel %0b", cyc, h.ack_valid, h.ack, h.nak, h.sel
          );
        hdr_valid     <= 1'b1;
        hdr_ack_valid <= h.ack_valid;
        hdr_ack       <= h.ack;
        hdr_nak       <= h.nak;
        hdr_sel       <= h.sel;
        // The header is seen in the next cycle
        if (h.ack_valid) begin
          ack_due.push_back(cyc + 1 + 2);
          ack_val.push_back(h.ack);
          last_ack = h.ack;
        end
        if (h.nak && h.sel && sel_mode) begin
          // Selective NAK: applied with its ack, naming the flit after it
          if (replaying) sel_in_gbn++;
          if (!h.ack_valid) first_naks++;
          sel_push_due.push_back(cyc + 1 + 2);
          sel_push_seq.push_back(h.ack_valid ? h.ack + 1'b1 : '0);
        end else if (h.nak) begin
          naks_seen++;
          if (replaying) naks_in_replay++;
          if (replaying && replay_wrapped) naks_after_wrap++;
          nak_due.push_back(cyc + 1 + 2);
        end
      end

      // Idle hold at random times, for a random number of cycles
      hold_prev = pm_hold;
      if (hold_left > 0) hold_left--;
      else if (hold_rand && $urandom_range(999) < hold_pct) hold_left = $urandom_range(300, 20);
      pm_hold <= (hold_left > 0);
    end
  end

  // NAK event two cycles after the header
  logic [2:0] nak_hist;
  logic [2:0] sel_hist;
  always @(posedge clk) begin
    if (!rst_n || link_clear) begin
      nak_hist <= '0;
      sel_hist <= '0;
    end else begin
      nak_hist <= {nak_hist[1:0], hdr_valid && hdr_nak};
      sel_hist <= {sel_hist[1:0], hdr_valid && hdr_nak && hdr_sel};
      if (evt_nak_rcvd != nak_hist[1]) fail("NAK event not two cycles after its header");
      else check_count++;
      if (evt_sel_nak_rcvd != sel_hist[1])
        fail("selective NAK event not two cycles after its header");
      else check_count++;
    end
  end

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Stops offering data, then waits until every flit is delivered and acked
  task automatic drain(input int limit);
    int n;
    data_limit = sent_abs;
    n = 0;
    while ((rx_abs != sent_abs || window_count() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    `CHECK(rx_abs == sent_abs, ("%0d of %0d flits delivered", rx_abs, sent_abs))
    `CHECK(window_count() == 0, ("%0d flits still outstanding", window_count()))
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    link_clear = 1'b1;
    @(negedge clk);
    link_clear = 1'b0;
  endtask

  task automatic pulse_replay_all();
    @(negedge clk);
    replay_all = 1'b1;
    @(negedge clk);
    replay_all = 1'b0;
  endtask

  // Flits in flight are lost, then everything outstanding is replayed
  task automatic retrain(input int cycles);
    // The transmitter stops at a flit boundary
    tx_stop = 1;
    wait_cycles(TRANSFERS * step_cycles + 2);
    @(negedge clk);
    link_active = 1'b0;
    tx_stop = 0;
    foreach (fwd_q[i]) fwd_q[i].good = 0;
    rev_q.delete();
    // The receiver drops its held flits when the retrain starts
    rx_held.delete();
    rx_sel_open = 0;
    wait_cycles(cycles);
    @(negedge clk);
    link_active = 1'b1;
    pulse_replay_all();
  endtask

  // A header that no receiver would send, queued behind the real ones
  task automatic forge_header(input bit ack_valid, input seq_t ack, input bit sel);
    rev_hdr_t h;
    h.due       = cyc;
    h.ack_valid = ack_valid;
    h.ack       = ack;
    h.nak       = 1;
    h.sel       = sel;
    rev_q.push_back(h);
    forged++;
  endtask

  // Sends a burst and lands a NAK, then a replay-all, at each phase of a flit
  task automatic run_phases();
    int period;
    period = TRANSFERS * step_cycles;
    for (int p = 0; p < period; p++) begin
      pulse_clear();
      rx_phase    = p;
      data_limit  = 40;
      corrupt_abs = 20;
      wait_cycles(period * 90);
      drain(4000);
      data_limit = 80;
      while (sent_abs < 60) @(posedge clk);
      while ((cyc % period) != p) @(posedge clk);
      pulse_replay_all();
      drain(4000);
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("flits=%d", flits)) flits = 2000;
    if (!$value$plusargs("fwd_err=%d", fwd_err)) fwd_err = 0;
    if (!$value$plusargs("rev_err=%d", rev_err)) rev_err = 0;
    if (!$value$plusargs("latency=%d", latency)) latency = 24;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 512;
    if (!$value$plusargs("data_pct=%d", data_pct)) data_pct = 90;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    half        = $test$plusargs("half");
    quarter     = $test$plusargs("quarter");
    sel_mode    = $test$plusargs("sel");
    trace       = $test$plusargs("trace");
    dup_sel_nak = $test$plusargs("dup_sel_nak");
    if (!$value$plusargs("hold_pct=%d", hold_pct)) hold_pct = 0;
    hold_rand        = hold_pct > 0;
    pm_hold          = 1'b0;
    hold_left        = 0;
    sel_hold         = 0;
    dup_pending      = 0;
    unack_due        = -1;

    step_cycles      = quarter ? 4 : half ? 2 : 1;
    rst_n            = 1'b0;
    link_clear       = 1'b0;
    link_active      = 1'b0;
    replay_all       = 1'b0;
    timeout          = 12'(timeout_cycles);
    beat_pre         = 1'b0;
    beat_pre_idx     = '0;
    new_beat_valid   = 1'b0;
    new_beat_idx     = '0;
    new_beat         = '0;
    new_flit_end     = 1'b0;
    new_flit_data    = 1'b0;
    new_flit_tags    = '{default: TAG_NONE};
    hdr_valid        = 1'b0;
    hdr_ack_valid    = 1'b0;
    hdr_ack          = '0;
    hdr_nak          = 1'b0;
    hdr_sel          = 1'b0;
    tx_enable        = 1'b0;
    tx_align         = 1'b1;
    tx_stop          = 1'b0;
    blackout_start   = -1;
    blackout_end     = -1;
    fwd_drop         = 0;
    replay_wrapped   = 0;
    naks_after_wrap  = 0;
    null_max_ahead   = 0;
    corrupt_abs      = -1;
    corrupt_replay_k = -1;
    rx_phase         = 1;
    data_limit       = 0;
    cyc              = 0;
    clear_models();

    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    link_active = 1'b1;
    clear_models();
    tx_enable = 1'b1;

    case (scenario)
      // NAK and replay-all at every phase of a new flit
      "phases": run_phases();

      // Replay across the sequence wrap
      "wrap": begin
        data_limit  = 600;
        corrupt_abs = 250;
        while (sent_abs < 520) @(posedge clk);
        corrupt_abs = 505;
        drain(20000);
        `CHECK(wrap_replays > 0, ("no replay crossed the sequence wrap"))
      end

      // A NAK arriving while a replay that has crossed the sequence wrap runs
      "wrap_nak": begin
        data_limit = 700;
        for (int r = 0; r < 2; r++) begin
          while (sent_abs < 200 + 256 * r) @(posedge clk);
          corrupt_abs = 236 + 256 * r;
          while (sent_abs < 237 + 256 * r) @(posedge clk);
          blackout_start   = cyc;
          blackout_end     = cyc + 100;
          corrupt_replay_k = 30;
          wait_cycles(800);
        end
        drain(20000);
        `CHECK(naks_after_wrap > 0, ("no NAK arrived during a replay past the sequence wrap"))
      end

      // A NAK arriving while a long replay runs
      "nak_in_replay": begin
        data_limit = 400;
        while (sent_abs < 100) @(posedge clk);
        corrupt_abs = 120;
        while (sent_abs < 121) @(posedge clk);
        blackout_start   = cyc;
        blackout_end     = cyc + 100;
        corrupt_replay_k = 3;
        wait_cycles(800);
        drain(20000);
        `CHECK(naks_in_replay > 0, ("no NAK arrived during a replay"))
      end

      // Acks withheld until the window is full
      "full": begin
        data_limit = 400;
        while (sent_abs < 50) @(posedge clk);
        blackout_start = cyc;
        blackout_end   = cyc + (WINDOW + 8) * TRANSFERS * step_cycles;
        while (cyc < blackout_end + 100) @(posedge clk);
        drain(20000);
        `CHECK(max_count == WINDOW, ("window reached %0d flits", max_count))
        `CHECK(full_nulls > 0, ("no null flit sent with the window full"))
      end

      // Acks lost for long enough to reach the timeout burst
      "timeout": begin
        data_limit = 300;
        while (sent_abs < 50) @(posedge clk);
        blackout_start = cyc;
        blackout_end   = cyc + (TIMEOUT_BURST + 1) * timeout_cycles + 200;
        while (cyc < blackout_end) @(posedge clk);
        drain(20000);
        `CHECK(timeouts_seen >= TIMEOUT_BURST, ("%0d timeouts", timeouts_seen))
        `CHECK(bursts_seen > 0, ("no timeout burst"))
      end

      // Retrain: flits in flight are lost, then everything outstanding is replayed
      "retrain": begin
        data_limit = 600;
        for (int r = 0; r < 3; r++) begin
          while (sent_abs < 100 + r * 150) @(posedge clk);
          retrain(150 + r * 7);
        end
        drain(20000);
      end

      // Link clear under traffic restarts numbering at zero
      "clear": begin
        for (int r = 0; r < 4; r++) begin
          data_limit = 1000;
          while (sent_abs < 60 + r * 17) @(posedge clk);
          wait_cycles(r);
          pulse_clear();
        end
        data_limit = 300;
        drain(20000);
      end

      // Resets and link clears at every phase of a flit under traffic
      "restart": begin
        data_limit = 1000;
        for (int r = 0; r < 8; r++) begin
          while (sent_abs < 40 + r * 9) @(posedge clk);
          wait_cycles(r);
          if (r % 2) begin
            @(negedge clk);
            rst_n = 1'b0;
            @(negedge clk);
            rst_n = 1'b1;
          end else begin
            pulse_clear();
          end
        end
        data_limit = 300;
        drain(20000);
      end

      // Replays overtaken by acks already on their way
      "overtake": begin
        data_limit = 1000;
        for (int r = 0; r < 12; r++) begin
          while (sent_abs < 60 + r * 70) @(posedge clk);
          wait_cycles(r % 4);
          pulse_replay_all();
        end
        drain(20000);
        `CHECK(overtakes > 0, ("no ack overtook a replay"))
      end

      // Corrupted first data flit after each link clear (ack not yet valid),
      // with the NAK landing at each phase of a new flit
      "sel_first": begin
        int period;
        period = TRANSFERS * step_cycles;
        for (int r = 0; r < 2 * period; r++) begin
          pulse_clear();
          rx_phase    = r % period;
          corrupt_abs = 0;
          data_limit  = 60 + 13 * r;
          wait_cycles(r);
          while (sent_abs < 40) @(posedge clk);
          drain(4000);
        end
        `CHECK(first_naks >= 2 * period, ("%0d selective NAKs with the ack not valid", first_naks))
        `CHECK(retransmits >= 2 * period,
               ("%0d retransmissions for %0d lost first flits", retransmits, 2 * period))

        // A retrain before the first acceptance, and flit 0 lost again in the
        // replay that follows it
        for (int r = 0; r < 3; r++) begin
          int first_before;
          first_before = first_naks;
          pulse_clear();
          corrupt_abs = 0;
          data_limit  = 50;
          while (sent_abs < 2 + r) @(posedge clk);
          corrupt_replay_k = 1;
          retrain(60 + 11 * r);
          while (sent_abs < 30) @(posedge clk);
          drain(4000);
          `CHECK(first_naks > first_before, ("no selective NAK without ack after retrain %0d", r))
        end
      end

      // Selective NAKs that name no outstanding flit
      "sel_stale": begin
        int retransmits_before;
        data_limit = 400;
        while (sent_abs < 100) @(posedge clk);
        forge_header(1, mb - 8'd5, 1);
        wait_cycles(40);
        forge_header(1, mb - 8'd1, 1);
        drain(20000);
        retransmits_before = retransmits;
        forge_header(1, seq_t'(sent_abs - 1), 1);
        wait_cycles(60);
        forge_header(0, '0, 1);
        wait_cycles(200);
        `CHECK(retransmits == retransmits_before, ("retransmission of a flit not outstanding"))
        `CHECK(sel_ignored >= 3, ("%0d selective NAKs ignored", sel_ignored))

        // A selective NAK whose ack is the last flit sent frees every flit and
        // names one not yet sent. The acks of the receiver are lost meanwhile.
        data_limit = sent_abs + 30;
        while (sent_abs < data_limit) @(posedge clk);
        blackout_start = cyc;
        blackout_end   = cyc + 400;
        rev_q.delete();
        while (rx_abs != sent_abs) @(posedge clk);
        wait_cycles(8);
        `CHECK(window_count() > 0, ("nothing outstanding before the NAK"))
        forge_header(1, seq_t'(sent_abs - 1), 1);
        wait_cycles(40);
        `CHECK(window_count() == 0, ("%0d flits outstanding after the NAK", window_count()))
        `CHECK(retransmits == retransmits_before, ("retransmission of a flit not yet sent"))
        while (cyc < blackout_end) @(posedge clk);
        data_limit  = 500;
        corrupt_abs = 450;
        drain(20000);
      end

      // A selective NAK that arrives while a go-back-N replay runs
      "sel_gbn": begin
        data_limit = 600;
        for (int r = 0; r < 3; r++) begin
          while (sent_abs < 100 + 150 * r) @(posedge clk);
          corrupt_abs = sent_abs + 5;
          sel_hold    = 1;
          while (!(rev_q.size() > 0 && rev_q[0].sel)) @(posedge clk);
          wait_cycles(20 + 9 * r);
          pulse_replay_all();
          while (!replaying) @(posedge clk);
          wait_cycles(4 * r);
          sel_hold = 0;
        end
        drain(20000);
        `CHECK(sel_in_gbn >= 3, ("%0d selective NAKs during a go-back-N replay", sel_in_gbn))

        // A go-back-N request meets a queued retransmission
        data_limit = 900;
        for (int r = 0; r < 6; r++) begin
          while (sent_abs < 620 + 40 * r || cyc < blackout_end + 100) @(posedge clk);
          @(negedge clk);
          // Headers are lost for a while, so that the queued flit stays
          // outstanding. The forged ack repeats the last one delivered.
          rev_q.delete();
          blackout_start = cyc;
          blackout_end   = cyc + 150;
          forge_header(1, last_ack, 1);
          replay_all = 1'b1;
          wait_cycles(1 + r % 3);
          @(negedge clk);
          replay_all = 1'b0;
        end
        drain(20000);
      end

      // Every flit of a full window lost, so that a null flit names E plus
      // the window, the largest number ahead that a receiver must accept
      "lost_window": begin
        for (int r = 0; r < 2; r++) begin
          data_limit = 40 + 300 * r;
          while (sent_abs < data_limit) @(posedge clk);
          drain(20000);
          @(negedge clk);
          fwd_drop = 1;
          rev_q.delete();
          blackout_start = cyc;
          blackout_end   = cyc + (WINDOW + 16) * TRANSFERS * step_cycles;
          data_limit     = sent_abs + 2 * WINDOW;
          while (window_count() < WINDOW) @(posedge clk);
          wait_cycles(4 * TRANSFERS * step_cycles);
          @(negedge clk);
          fwd_drop = 0;
          while (cyc < blackout_end) @(posedge clk);
          drain(20000);
        end
        `CHECK(null_max_ahead == WINDOW,
               ("null flits named at most %0d above E, expected %0d", null_max_ahead, WINDOW))
      end

      // Lost retransmissions, recovered by the replay timer
      "sel_timeout": begin
        data_limit = 800;
        for (int r = 0; r < 4; r++) begin
          while (sent_abs < 100 + 150 * r) @(posedge clk);
          corrupt_abs      = sent_abs + 3;
          corrupt_replay_k = 1;
          wait_cycles(400);
        end
        drain(20000);
        `CHECK(timeouts_in_sel > 0, ("no replay timeout during a selective episode"))
      end

      // Retransmissions around the sequence wrap
      "sel_wrap": begin
        data_limit  = 800;
        corrupt_abs = 254;
        while (sent_abs < 300) @(posedge clk);
        corrupt_abs = 511;
        while (sent_abs < 600) @(posedge clk);
        corrupt_abs = 767;
        while (sent_abs < 780) @(posedge clk);
        drain(20000);
        `CHECK(retx_wrap >= 3, ("%0d retransmissions at the wrap", retx_wrap))
      end

      // Outstanding count at link clears, one with the window full
      "unack": begin
        data_limit = 1000;
        while (sent_abs < 50) @(posedge clk);
        blackout_start = cyc;
        blackout_end   = cyc + (WINDOW + 8) * TRANSFERS * step_cycles;
        while (cyc < blackout_end) @(posedge clk);
        pulse_clear();
        for (int r = 0; r < 6; r++) begin
          data_limit = 1000;
          while (sent_abs < 30 + r * 11) @(posedge clk);
          wait_cycles(r);
          pulse_clear();
        end
        data_limit = 200;
        wait_cycles(4);
        drain(20000);
        `CHECK(unack_max == WINDOW, ("largest count at a clear %0d", unack_max))
        `CHECK(unack_checks >= 7, ("%0d counts checked", unack_checks))
      end

      // NAKs that find nothing outstanding, with the acks on time and with
      // the acks lost so that the NAK's own ack frees everything
      "nak_empty": begin
        int replays_before;
        data_limit = 200;
        for (int r = 0; r < 2 * TRANSFERS * step_cycles; r++) begin
          while (sent_abs < data_limit) @(posedge clk);
          drain(20000);
          wait_cycles(r);
          replays_before = replays_seen;
          forge_header(1, seq_t'(sent_abs - 1), 0);
          wait_cycles(60);
          `CHECK(replays_seen == replays_before, ("replay started with nothing outstanding"))
          data_limit = sent_abs + 20;
          while (sent_abs < data_limit) @(posedge clk);
          blackout_start = cyc;
          blackout_end   = cyc + 300;
          rev_q.delete();
          while (rx_abs != sent_abs) @(posedge clk);
          wait_cycles(8 + r);
          `CHECK(window_count() > 0, ("nothing outstanding before the NAK"))
          forge_header(1, seq_t'(sent_abs - 1), 0);
          wait_cycles(40);
          `CHECK(window_count() == 0, ("%0d flits outstanding after the NAK", window_count()))
          `CHECK(replays_seen == replays_before, ("replay of flits that the NAK acknowledged"))
          while (cyc < blackout_end) @(posedge clk);
          data_limit = sent_abs + 40;
        end
        drain(20000);
        `CHECK(naks_nothing_out >= 4 * TRANSFERS * step_cycles,
               ("%0d NAKs found nothing outstanding", naks_nothing_out))
      end

      // A NAK with nothing outstanding reaches an idle transmitter: the
      // request stays busy while no flit starts, and the first flit after
      // the exit takes it without a replay
      "nak_idle": begin
        int replays_before;
        data_limit = 100;
        for (int r = 0; r < 4; r++) begin
          while (sent_abs < data_limit) @(posedge clk);
          drain(20000);
          @(negedge clk);
          hold_left = 1_000_000;
          tx_stop   = 1;
          wait_cycles(TRANSFERS * step_cycles + 2);
          replays_before = replays_seen;
          busy_cycles    = 0;
          forge_header(1, seq_t'(sent_abs - 1), 0);
          wait_cycles(200);
          `CHECK(pm_busy, ("NAK to an idle transmitter left the unit not busy"))
          `CHECK(busy_cycles > 150, ("busy for %0d of 200 idle cycles", busy_cycles))
          tx_stop = 0;
          wait_cycles(20 + r);
          `CHECK(!pm_busy, ("still busy after the first flit of the exit"))
          @(negedge clk);
          hold_left = 0;
          wait_cycles(40);
          `CHECK(replays_seen == replays_before, ("replay started with nothing outstanding"))
          data_limit = sent_abs + 50;
        end
        drain(20000);
      end

      // Acks lost while the transmitter holds for idle: the replay timer
      // runs, and its replay waits for the hold to end
      "hold_timeout": begin
        data_limit = 600;
        for (int r = 0; r < 4; r++) begin
          while (sent_abs < 60 + 120 * r) @(posedge clk);
          @(negedge clk);
          rev_q.delete();
          blackout_start = cyc;
          blackout_end   = cyc + 2 * timeout_cycles;
          hold_left      = 3 * timeout_cycles;
          wait_cycles(3 * timeout_cycles + 10);
        end
        drain(20000);
        `CHECK(timeouts_in_hold >= 4, ("%0d replay timeouts during a hold", timeouts_in_hold))
      end

      default: begin
        data_limit = flits;
        while (sent_abs < flits) @(posedge clk);
        drain(50000);
      end
    endcase

    // Quiet link: no replay and no timeout with nothing outstanding
    begin
      int timeouts_before;
      timeouts_before = timeouts_seen;
      wait_cycles(3 * timeout_cycles + 100);
      `CHECK(timeouts_seen == timeouts_before, ("timeout with nothing outstanding"))
    end

    $display(
        "RESULT flits=%0d delivered=%0d replays=%0d naks=%0d naks_in_replay=%0d timeouts=%0d bursts=%0d max_window=%0d wraps=%0d naks_after_wrap=%0d overtakes=%0d checks=%0d",
        sent_abs, delivered, replays_seen, naks_seen, naks_in_replay, timeouts_seen, bursts_seen,
        max_count, wrap_replays, naks_after_wrap, overtakes, check_count);
    $display(
        "RESULT sel_naks=%0d queued=%0d dups=%0d ignored=%0d retransmits=%0d in_gbn=%0d timeouts_in_sel=%0d fallbacks=%0d first=%0d wrap=%0d unack_checks=%0d unack_max=%0d forged=%0d",
        sel_naks, sel_queued, sel_dups, sel_ignored, retransmits, sel_in_gbn, timeouts_in_sel,
        fallbacks, first_naks, retx_wrap, unack_checks, unack_max, forged);
    $display(
        "RESULT hold nulls=%0d busy=%0d busy_in_hold=%0d replays_in_hold=%0d timeouts_in_hold=%0d naks_nothing_out=%0d null_max_ahead=%0d",
        hold_nulls, busy_cycles, busy_in_hold, replays_in_hold, timeouts_in_hold, naks_nothing_out,
        null_max_ahead);
    `CHECK(delivered > 0, ("nothing delivered"))
    if (hold_rand) begin
      `CHECK(hold_nulls > 0, ("no flit decided during a hold"))
      `CHECK(busy_in_hold > 0, ("never busy during a hold"))
    end
    if (sel_mode && fwd_err > 0) `CHECK(retransmits > 0, ("no selective retransmission"))
    if (dup_sel_nak) `CHECK(sel_dups > 0, ("no repeated selective NAK met its queued flit"))
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", error_count);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
