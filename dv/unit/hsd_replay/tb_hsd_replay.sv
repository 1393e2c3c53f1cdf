// ============================================================================
// tb_hsd_replay.sv : replay unit against a lossy link model
// ============================================================================

`define CHECK(cond, text) \
  begin \
    check_count++; \
    if (!(cond)) fail($sformatf text); \
  end

module tb_hsd_replay;
  import hsd_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int WATCHDOG = 400_000;
  localparam int WINDOW = REPLAY_FLITS;
  localparam int NAK_TIMEOUT = 256;
  localparam int TIMEOUT_BURST = 4;
  localparam int NAK_LATENCY = 3;

  int unsigned         error_count;
  int unsigned         check_count;
  longint              cyc;

  // Plusargs
  bit                  half;
  int                  flits;
  int                  fwd_err;
  int                  rev_err;
  int                  latency;
  int                  timeout_cycles;
  int                  data_pct;
  string               scenario;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                clk;
  logic                rst_n;
  logic                link_clear;
  logic                link_active;
  logic                replay_all;
  logic         [11:0] timeout;
  replay_mode_e        mode;
  seq_t                seq;
  beat_t               rd_beat;
  flit_tags_t          rd_tags;
  logic                beat_pre;
  beat_idx_t           beat_pre_idx;
  logic                new_beat_valid;
  beat_idx_t           new_beat_idx;
  beat_t               new_beat;
  logic                new_flit_end;
  logic                new_flit_data;
  flit_tags_t          new_flit_tags;
  logic                hdr_valid;
  logic                hdr_ack_valid;
  seq_t                hdr_ack;
  logic                hdr_nak;
  logic                timeout_burst;
  logic                evt_nak_rcvd;
  logic                evt_replay;
  logic                evt_timeout;

  initial clk = 1'b0;
  always #1 clk = !clk;

  hsd_replay u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_link_clear    (link_clear),
      .i_link_active   (link_active),
      .i_replay_all    (replay_all),
      .i_timeout       (timeout),
      .o_mode          (mode),
      .o_seq           (seq),
      .o_beat          (rd_beat),
      .o_tags          (rd_tags),
      .i_beat_pre      (beat_pre),
      .i_beat_pre_idx  (beat_pre_idx),
      .i_new_beat_valid(new_beat_valid),
      .i_new_beat_idx  (new_beat_idx),
      .i_new_beat      (new_beat),
      .i_new_flit_end  (new_flit_end),
      .i_new_flit_data (new_flit_data),
      .i_new_flit_tags (new_flit_tags),
      .i_hdr_valid     (hdr_valid),
      .i_hdr_ack_valid (hdr_ack_valid),
      .i_hdr_ack       (hdr_ack),
      .i_hdr_nak       (hdr_nak),
      .o_timeout_burst (timeout_burst),
      .o_evt_nak_rcvd  (evt_nak_rcvd),
      .o_evt_replay    (evt_replay),
      .o_evt_timeout   (evt_timeout)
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
  seq_t         prev_seq;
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
    prev_seq        = '0;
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
  endtask

  // --------------------------------------------------------------------------
  // Flit start checks
  // --------------------------------------------------------------------------
  task automatic flit_start_check(input replay_mode_e m, input seq_t s);
    bit   trig;
    seq_t cand;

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

    cand = prev_seq + 1'b1;
    if (prev_mode == RP_REPLAY && seq_dist(mb, cand) > window_count()) begin
      cand = mb;
      if (m == RP_REPLAY) overtakes++;
    end

    case (m)
      RP_REPLAY: begin
        `CHECK(prev_mode != RP_NEW, ("replay flit directly after a new flit"))
        if (prev_mode == RP_NULL) begin
          `CHECK(s == mb, ("replay starts at %0d, oldest outstanding is %0d", s, mb))
          `CHECK(evt_replay_seen, ("replay started without its event"))
          evt_replay_seen = 0;
        end else begin
          `CHECK(s == cand, ("replay continues at %0d, expected %0d", s, cand))
          if (prev_mode == RP_REPLAY && prev_seq == 8'hFF && s == 8'h00) wrap_replays++;
        end
        `CHECK(seq_dist(mb, s) < window_count(),
               ("replay of %0d outside the window %0d+%0d", s, mb, window_count()))
        replaying = 1;
      end
      RP_NEW: begin
        `CHECK(s == seq_t'(sent_abs), ("new flit numbered %0d, expected %0d", s, seq_t'(sent_abs)))
        `CHECK(window_count() < WINDOW, ("new flit with %0d flits outstanding", window_count()))
        if (prev_mode == RP_REPLAY) begin
          `CHECK(cand == seq_t'(sent_abs),
                 ("new flit before the replay caught up (at %0d of %0d)", cand, seq_t'(sent_abs)))
        end
        replaying = 0;
      end
      default: begin
        if (window_count() >= WINDOW) full_nulls++;
      end
    endcase
    prev_mode = m;
    prev_seq  = s;
  endtask

  // --------------------------------------------------------------------------
  // Receiver model: go-back-N receive rules
  // --------------------------------------------------------------------------
  task automatic rx_flit(input fwd_flit_t f);
    bit error;
    error = 0;
    if (!f.good) begin
      error = 1;
    end else if (f.is_data) begin
      if (f.seq == seq_t'(rx_abs)) begin
        `CHECK(ref_beat.exists(rx_abs), ("flit %0d delivered before it was sent", rx_abs))
        for (int k = 0; k < BEATS_PER_FLIT; k++) begin
          `CHECK(f.beats[k] == ref_beat[rx_abs][k],
                 ("flit %0d beat %0d payload differs", rx_abs, k))
        end
        `CHECK(f.tags == ref_tags[rx_abs], ("flit %0d tags differ", rx_abs))
        rx_abs++;
        delivered++;
        rx_episode = 0;
      end else if (seq_dist(seq_t'(rx_abs), f.seq) < 128) begin
        error = 1;
      end
    end
    if (error && !rx_episode) begin
      rx_episode   = 1;
      rx_nak_owed  = 1;
      rx_nak_timer = NAK_TIMEOUT;
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle model
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cyc = cyc + 1;
    if (!rst_n || link_clear) begin
      // The DUT clears at this edge, and so does the partner
      clear_models();
      tx_align = 1;
      beat_pre       <= 1'b0;
      new_beat_valid <= 1'b0;
      new_flit_end   <= 1'b0;
      hdr_valid      <= 1'b0;
    end else begin
      // Triggers that act on a flit start in this cycle
      if (evt_timeout) trig_due.push_back(cyc);
      if (replay_all) trig_due.push_back(cyc + 1);

      // Replay read data, one cycle after each read
      if (rd_pending) begin
        cur_beats[rd_idx] = rd_beat;
        if (rd_idx == 0) cur_tags = rd_tags;
        if (rd_idx == BEATS_PER_FLIT - 1) begin
          fwd_flit_t f;
          int a;
          a = abs_of(cur_seq);
          for (int k = 0; k < BEATS_PER_FLIT; k++) begin
            `CHECK(cur_beats[k] == ref_beat[a][k],
                   ("replayed flit %0d beat %0d differs", cur_seq, k))
          end
          `CHECK(cur_tags == ref_tags[a], ("replayed flit %0d tags differ", cur_seq))
          replay_run++;
          f.due  = cyc + latency;
          f.good = !($urandom_range(999) < fwd_err) && !(replay_run == corrupt_replay_k);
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
      if (beat_pre && beat_pre_idx == 2'd0) begin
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
      if (beat_pre && beat_pre_idx == 2'd0 && cur_mode != RP_REPLAY) replay_run = 0;

      // Null flits can be corrupted too
      if (beat_pre && beat_pre_idx == 2'd3 && cur_mode == RP_NULL) begin
        fwd_flit_t f;
        f.due     = cyc + latency;
        f.good    = !($urandom_range(999) < fwd_err);
        f.is_data = 0;
        f.seq     = '0;
        fwd_q.push_back(f);
      end

      // New flit beats, written one cycle after their beat request
      new_beat_valid <= 1'b0;
      new_flit_end   <= 1'b0;
      new_flit_data  <= 1'b0;
      if (beat_pre && cur_mode == RP_NEW) begin
        new_beat_valid <= 1'b1;
        new_beat_idx   <= beat_pre_idx;
        new_beat       <= cur_beats[beat_pre_idx];
        if (beat_pre_idx == 2'd3) begin
          fwd_flit_t f;
          new_flit_end  <= 1'b1;
          new_flit_data <= cur_data;
          new_flit_tags <= cur_tags;
          f.due     = cyc + 1 + latency;
          f.good    = !($urandom_range(999) < fwd_err) && !(cur_data && sent_abs == corrupt_abs);
          f.is_data = cur_data;
          f.seq     = cur_seq;
          f.beats   = cur_beats;
          f.tags    = cur_tags;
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
      if (tx_align && (cyc % (BEATS_PER_FLIT * step_cycles)) == 0) tx_align = 0;
      if (tx_enable && link_active && !tx_align && !(tx_stop && pre_next_idx == 0)) begin
        if (pre_wait == 0) begin
          beat_pre     <= 1'b1;
          beat_pre_idx <= beat_idx_t'(pre_next_idx);
          pre_next_idx = (pre_next_idx + 1) % BEATS_PER_FLIT;
          pre_wait     = step_cycles - 1;
        end else begin
          pre_wait--;
        end
      end

      // Acks take effect two cycles after their header
      while (ack_due.size() > 0 && ack_due[0] <= cyc) begin
        seq_t a;
        void'(ack_due.pop_front());
        a = ack_val.pop_front();
        if (seq_dist(mb, a) < window_count()) begin
          mb = a + 1'b1;
          quiet_since = cyc;
          quiet_wait = timeout_cycles + 1;
          consec_timeouts = 0;
        end
      end
      max_count = (window_count() > max_count) ? window_count() : max_count;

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
      if (rx_episode && rx_nak_timer > 0) begin
        rx_nak_timer--;
        if (rx_nak_timer == 0) begin
          rx_nak_owed  = 1;
          rx_nak_timer = NAK_TIMEOUT;
        end
      end

      // Receiver sends one header per flit time
      if ((cyc % (BEATS_PER_FLIT * step_cycles)) == rx_phase && link_active) begin
        rev_hdr_t h;
        h.due       = cyc + latency;
        h.ack_valid = (rx_abs > 0);
        h.ack       = seq_t'(rx_abs - 1);
        h.nak       = rx_nak_owed;
        rx_nak_owed = 0;
        if (!($urandom_range(999) < rev_err) && !(cyc >= blackout_start && cyc < blackout_end))
          rev_q.push_back(h);
      end

      // Reverse channel into the DUT
      hdr_valid <= 1'b0;
      if (rev_q.size() > 0 && rev_q[0].due <= cyc) begin
        rev_hdr_t h;
        h = rev_q.pop_front();
        hdr_valid     <= 1'b1;
        hdr_ack_valid <= h.ack_valid;
        hdr_ack       <= h.ack;
        hdr_nak       <= h.nak;
        // The header is seen in the next cycle
        if (h.ack_valid) begin
          ack_due.push_back(cyc + 1 + 2);
          ack_val.push_back(h.ack);
        end
        if (h.nak) begin
          naks_seen++;
          if (replaying) naks_in_replay++;
          trig_due.push_back(cyc + 1 + NAK_LATENCY);
        end
      end
    end
  end

  // NAK event two cycles after the header
  logic [2:0] nak_hist;
  always @(posedge clk) begin
    if (!rst_n || link_clear) begin
      nak_hist <= '0;
    end else begin
      nak_hist <= {nak_hist[1:0], hdr_valid && hdr_nak};
      if (evt_nak_rcvd != nak_hist[1]) fail("NAK event not two cycles after its header");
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

  // Sends a burst and lands a NAK, then a replay-all, at each phase of a flit
  task automatic run_phases();
    int period;
    period = BEATS_PER_FLIT * step_cycles;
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
    half             = $test$plusargs("half");

    step_cycles      = half ? 2 : 1;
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
    tx_enable        = 1'b0;
    tx_align         = 1'b1;
    tx_stop          = 1'b0;
    blackout_start   = -1;
    blackout_end     = -1;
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
        blackout_end   = cyc + (WINDOW + 8) * BEATS_PER_FLIT * step_cycles;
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
          // The transmitter stops at a flit boundary
          tx_stop = 1;
          wait_cycles(BEATS_PER_FLIT * step_cycles + 2);
          @(negedge clk);
          link_active = 1'b0;
          tx_stop = 0;
          foreach (fwd_q[i]) fwd_q[i].good = 0;
          rev_q.delete();
          wait_cycles(150 + r * 7);
          @(negedge clk);
          link_active = 1'b1;
          pulse_replay_all();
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
        "RESULT flits=%0d delivered=%0d replays=%0d naks=%0d naks_in_replay=%0d timeouts=%0d bursts=%0d max_window=%0d wraps=%0d overtakes=%0d checks=%0d",
        sent_abs, delivered, replays_seen, naks_seen, naks_in_replay, timeouts_seen, bursts_seen,
        max_count, wrap_replays, overtakes, check_count);
    `CHECK(delivered > 0, ("nothing delivered"))
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", error_count);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
