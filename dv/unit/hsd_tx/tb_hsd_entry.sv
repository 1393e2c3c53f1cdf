// ============================================================================
// tb_hsd_entry.sv : idle entry and retrain with transmitter, replay and idle units
// ============================================================================

module tb_hsd_entry;
  import hsd_pkg::*;

  localparam int unsigned QDEPTH = 32;
  localparam int unsigned ACK_DELAY = 24;
  localparam int unsigned ENTRY_TIME = 16;
  localparam int unsigned REFRESH = 60;
  localparam int unsigned EXIT_BLOCKS = 4;
  localparam int unsigned RETRAIN_CYCLES = 60;
  localparam int unsigned OFFSET_LOW = 4;
  localparam int unsigned NUM_OFFSETS = 9;
  localparam longint unsigned WATCHDOG = 2_000_000;

  // ==========================================================================
  // Clock, reset and DUTs
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  bit                                      half;
  bit                                      sel_mode;
  bit                                      fec;
  tx_pattern_e                             pattern;
  logic                                    link_active;
  logic                                    replay_all;
  lane_map_t                               tx_map;
  logic           [NUM_PROTOCOLS-1:0]      wr_valid;
  logic           [NUM_PROTOCOLS-1:0][2:0] wr_count;
  chunk_t         [NUM_PROTOCOLS-1:0]      wr_slots;
  logic           [NUM_PROTOCOLS-1:0][3:0] wr_end;
  logic           [NUM_PROTOCOLS-1:0]      wr_ready;
  logic           [NUM_PROTOCOLS-1:0]      egr_valid;
  logic           [NUM_PROTOCOLS-1:0]      egr_more;
  logic           [NUM_PROTOCOLS-1:0][2:0] egr_count;
  chunk_t         [NUM_PROTOCOLS-1:0]      egr_slots;
  logic           [NUM_PROTOCOLS-1:0]      egr_take;
  logic                                    egr_short;
  replay_mode_e                            rp_mode;
  seq_t                                    rp_seq;
  beat_t                                   rp_beat;
  flit_tags_t                              rp_tags;
  logic                                    beat_pre;
  beat_idx_t                               beat_pre_idx;
  logic                                    new_beat_valid;
  beat_idx_t                               new_beat_idx;
  beat_t                                   new_beat;
  logic                                    new_flit_end;
  logic                                    new_flit_data;
  flit_tags_t                              new_flit_tags;
  logic                                    hdr_valid;
  seq_t                                    hdr_ack;
  logic                                    pm_busy;
  logic                                    pm_unacked;
  logic                                    flit_busy;
  logic                                    idle_req;
  logic                                    idle_start;
  logic                                    exit_req;
  logic                                    exit_done;
  logic                                    tx_hold;
  pm_tx_state_e                            tx_state;
  pm_exit_cause_e                          exit_cause;

  for (genvar p = 0; p < NUM_PROTOCOLS; p++) begin : g_queue
    hsd_slot_queue #(
        .DEPTH(QDEPTH)
    ) u_queue (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_clear      (1'b0),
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
      .i_wrr_weight      ('0),
      .i_pattern         (pattern),
      .i_half            (half),
      .i_link_clear      (1'b0),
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
      .i_ack_valid       (1'b0),
      .i_ack_seq         ('0),
      .i_nak_req         (1'b0),
      .o_nak_sent        (),
      .i_cred_field      ('0),
      .o_cred_field_taken(),
      .o_hdr_sent        (),
      .o_tx_logical      (),
      .o_tx_parity       (),
      .o_tx_pattern_word (),
      .o_tx_pattern      (),
      .i_nak_sel         (1'b0),
      .i_link_active     (link_active),
      .i_tx_map          (tx_map),
      .i_fec             (fec),
      .i_parity_lane     (lane_idx_t'(NUM_PHY_LANES - 1)),
      .i_pm_idle_req     (idle_req),
      .i_pm_exit_req     (exit_req),
      .i_pm_exit_blocks  (pm_exit_t'(EXIT_BLOCKS)),
      .o_pm_idle_start   (idle_start),
      .o_pm_exit_done    (exit_done),
      .o_phy_tx_elec_idle(),
      .i_hold            (1'b0),
      .o_pm_flit_busy    (flit_busy),
      .i_test_enable     (1'b0)
  );

  hsd_replay u_replay (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_link_clear      (1'b0),
      .i_link_active     (link_active),
      .i_replay_all      (replay_all),
      .i_timeout         ('0),
      .o_mode            (rp_mode),
      .o_seq             (rp_seq),
      .o_beat            (rp_beat),
      .o_tags            (rp_tags),
      .i_beat_pre        (beat_pre),
      .i_beat_pre_idx    (beat_pre_idx),
      .i_new_beat_valid  (new_beat_valid),
      .i_new_beat_idx    (new_beat_idx),
      .i_new_beat        (new_beat),
      .i_new_flit_end    (new_flit_end),
      .i_new_flit_data   (new_flit_data),
      .i_new_flit_tags   (new_flit_tags),
      .i_hdr_valid       (hdr_valid),
      .i_hdr_ack_valid   (1'b1),
      .i_hdr_ack         (hdr_ack),
      .i_hdr_nak         (1'b0),
      .o_timeout_burst   (),
      .o_evt_nak_rcvd    (),
      .o_evt_replay      (),
      .o_evt_timeout     (),
      .i_sel_mode        (sel_mode),
      .i_hdr_sel         (1'b0),
      .o_unacked_valid   (),
      .o_unacked_count   (),
      .o_evt_sel_nak_rcvd(),
      .o_evt_retransmit  (),
      .i_pm_hold         (tx_hold),
      .o_pm_busy         (pm_busy),
      .o_pm_unacked      (pm_unacked)
  );

  hsd_pm u_pm (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_active             (link_active),
      .i_enable             (1'b1),
      .i_partner_support    (1'b1),
      .i_rx_framed          (1'b1),
      .i_partner_exit_blocks(pm_exit_t'(EXIT_BLOCKS)),
      .i_own_exit_blocks    (pm_exit_t'(EXIT_BLOCKS)),
      .i_entry_time         (pm_time_t'(ENTRY_TIME)),
      .i_refresh            (pm_time_t'(REFRESH)),
      .i_stay               ('0),
      .i_sw_exit            (1'b0),
      .i_egr_valid          (egr_valid),
      .i_replay_busy        (pm_busy),
      .i_unacked            (pm_unacked),
      .i_flit_busy          (flit_busy),
      .i_own_hold           (1'b0),
      .i_own_urgent         (1'b0),
      .i_partner_hold       (1'b0),
      .i_ack_owed           (1'b0),
      .i_nak_owed           (1'b0),
      .i_cred_owed          (1'b0),
      .o_tx_idle_req        (idle_req),
      .i_tx_idle_start      (idle_start),
      .o_tx_exit_req        (exit_req),
      .i_tx_exit_done       (exit_done),
      .o_tx_hold            (tx_hold),
      .i_rx_idle_flit       (1'b0),
      .i_rx_map             (tx_map),
      .i_rx_half            (half),
      .i_rx_valid           ('1),
      .i_phy_rx_elec_idle   ('0),
      .o_phy_rx_low_power   (),
      .o_rx_lanes           (),
      .o_rx_idle            (),
      .o_rx_gate            (),
      .o_rx_wake            (),
      .i_exit_comma         (1'b0),
      .i_exit_framed        (1'b0),
      .i_exit_marker        (1'b0),
      .i_exit_offset_err    (1'b0),
      .o_dll_catch_up       (),
      .o_retrain_req        (),
      .o_tx_state           (tx_state),
      .o_rx_state           (),
      .o_exit_cause         (exit_cause),
      .o_evt_entry          (),
      .o_evt_exit           (),
      .o_evt_refresh        (),
      .o_evt_false_wake     (),
      .o_evt_exit_fail      ()
  );

  always_comb begin
    for (int l = 0; l < NUM_DATA_LANES; l++) tx_map[l] = lane_idx_t'(l);
  end

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  // A cycle is numbered by cyc during it; the clocked process reads the
  // signals of cycle cyc at its closing edge and then counts on.
  longint unsigned cyc = 0;
  int unsigned     errors = 0;
  longint unsigned checks = 0;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  function automatic int unsigned cycles_per_flit();
    return half ? 2 * BEATS_PER_FLIT : BEATS_PER_FLIT;
  endfunction

  // ==========================================================================
  // Slot streams
  // ==========================================================================

  slot_t       written      [NUM_PROTOCOLS] [$];
  int unsigned rx_ptr       [NUM_PROTOCOLS];
  int unsigned next_id      [NUM_PROTOCOLS];
  slot_t       marked_slot;
  bit          marked_valid;

  function automatic slot_t make_slot(int unsigned p, int unsigned id);
    return {32'hC0DE_0000 | 32'(p), 32'(id), ~32'(id), 32'h5A5A_0000 | 32'(p)};
  endfunction

  // Writes one packet of count slots into queue p during cycle cyc
  task automatic write_packet(int unsigned p, int unsigned count);
    chunk_t slots;
    slots = '0;
    for (int s = 0; s < int'(count); s++) begin
      slots[s] = make_slot(p, next_id[p]);
      written[p].push_back(slots[s]);
      next_id[p]++;
    end
    if (!wr_ready[p]) fail($sformatf("queue %0d not ready for a write", p));
    wr_valid[p] = 1'b1;
    wr_count[p] = 3'(count);
    wr_slots[p] = slots;
    wr_end[p]   = 4'(1 << (count - 1));
  endtask

  // ==========================================================================
  // Partner model
  // ==========================================================================

  // Flit in progress as the transmitter sends it
  typedef enum int {
    F_NEW,
    F_REPLAY,
    F_NULL,
    F_IDLE
  } flit_kind_e;

  flit_kind_e      cur_kind = F_NULL;
  seq_t            cur_seq = '0;
  chunk_t          cur_chunks            [BEATS_PER_FLIT];
  bit              cur_lost = 1'b0;
  bit              cur_taken = 1'b0;
  longint unsigned cur_start = 0;
  bit              bc_valid = 1'b0;
  beat_idx_t       bc_idx = '0;
  int unsigned     entry_left = 0;
  bit              take_blocked = 1'b0;

  // Receiver: E, acks due, delivery of the marked slot
  seq_t            rx_expected = '0;
  longint unsigned ack_due               [             $];
  seq_t            ack_seq_q             [             $];
  longint unsigned data_ended = 0;
  longint unsigned data_acked = 0;
  seq_t            acked_next = '0;
  longint unsigned marked_start = 0;
  bit              marked_seen = 1'b0;
  longint unsigned gaps = 0;
  longint unsigned duplicates = 0;
  longint unsigned idle_flits = 0;
  longint unsigned lost_flits = 0;

  // Events of the round
  longint unsigned req_cycle = 0;
  longint unsigned req_count = 0;
  longint unsigned done_count = 0;
  longint unsigned req_first = 0;
  longint unsigned done_first = 0;
  pm_exit_cause_e  first_cause = PX_NONE;

  task automatic deliver(chunk_tag_e tag, chunk_t chunk, bit short_chunk);
    int unsigned p;
    p = int'(tag) - 1;
    for (int s = 0; s < (short_chunk ? SLOTS_PER_CHUNK - 1 : SLOTS_PER_CHUNK); s++) begin
      if (chunk[s] == NOP_SLOT) continue;
      checks++;
      if (rx_ptr[p] >= written[p].size()) begin
        fail($sformatf("protocol %0d slot delivered that was never written", p));
      end else if (chunk[s] != written[p][rx_ptr[p]]) begin
        fail($sformatf("protocol %0d slot %0d lost, repeated or out of order", p, rx_ptr[p]));
      end
      if (marked_valid && chunk[s] == marked_slot) begin
        marked_seen  = 1'b1;
        marked_start = cur_start;
      end
      rx_ptr[p]++;
    end
  endtask

  task automatic flit_end(flit_tags_t tags);
    bit is_data;
    is_data = (cur_kind == F_REPLAY) || (cur_kind == F_NEW && tags != '0);
    if (cur_kind == F_NEW && is_data) data_ended++;
    if (!is_data) return;
    if (cur_lost) begin
      lost_flits++;
    end else if (cur_seq == rx_expected) begin
      for (int k = 0; k < BEATS_PER_FLIT; k++) begin
        if (tags[k] != TAG_NONE) deliver(tags[k], cur_chunks[k], k == BEATS_PER_FLIT - 1);
      end
      rx_expected++;
      ack_due.push_back(cyc + ACK_DELAY);
      ack_seq_q.push_back(rx_expected - seq_t'(1));
    end else if (seq_t'(cur_seq - rx_expected) < seq_t'(128)) begin
      gaps++;
      fail($sformatf("flit %0d received with %0d expected", cur_seq, rx_expected));
    end else begin
      duplicates++;
      ack_due.push_back(cyc + ACK_DELAY);
      ack_seq_q.push_back(rx_expected - seq_t'(1));
    end
  endtask

  // Acks reach the replay unit while the link is active, and an ack due
  // during a retrain is lost
  task automatic drive_acks();
    hdr_valid = 1'b0;
    while (ack_due.size() != 0 && ack_due[0] <= cyc) begin
      seq_t s;
      void'(ack_due.pop_front());
      s = ack_seq_q.pop_front();
      if (link_active) begin
        hdr_valid = 1'b1;
        hdr_ack   = s;
      end
    end
  endtask

  function automatic longint unsigned outstanding();
    return data_ended - data_acked + longint'(cur_kind == F_NEW && cur_taken);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_kind     = F_NULL;
      cur_lost     = 1'b0;
      cur_taken    = 1'b0;
      bc_valid     = 1'b0;
      entry_left   = 0;
      take_blocked = 1'b0;
    end else begin
      // Acks counted when the replay unit sees them
      if (hdr_valid) begin
        data_acked += longint'(seq_t'(hdr_ack + seq_t'(1) - acked_next));
        acked_next = hdr_ack + seq_t'(1);
      end

      // Beat cycle of the current flit
      if (bc_valid) begin
        chunk_t c;
        c = '0;
        if (!link_active) cur_lost = 1'b1;
        if (egr_take != '0) begin
          if (cur_kind != F_NEW) fail("chunk taken outside a new flit");
          if (take_blocked) fail("chunk taken between the entry decision and the exit");
          for (int p = 0; p < NUM_PROTOCOLS; p++) if (egr_take[p]) c = egr_slots[p];
          if (bc_idx == 2'd3) c[SLOTS_PER_CHUNK-1] = NOP_SLOT;
          cur_taken = 1'b1;
        end
        if (cur_kind == F_NEW) begin
          if (!new_beat_valid) fail("new beat not offered to the replay unit");
          cur_chunks[bc_idx] = c;
        end else if (cur_kind == F_REPLAY) begin
          cur_chunks[bc_idx] = rp_beat;
        end
        if (bc_idx == 2'd3) begin
          if (cur_kind == F_NEW) flit_end(new_flit_tags);
          else if (cur_kind == F_REPLAY) flit_end(rp_tags);
          cur_taken = 1'b0;
        end
      end

      // Flit start: the two after the entry request are IDLE flits
      if (beat_pre && beat_pre_idx == 2'd0) begin
        if (entry_left > 0 && link_active) begin
          cur_kind = F_IDLE;
          entry_left--;
          idle_flits++;
          checks++;
          if (outstanding() != 0)
            fail($sformatf("IDLE flit with %0d data flits unacknowledged", outstanding()));
        end else begin
          cur_kind = (rp_mode == RP_NEW) ? F_NEW : (rp_mode == RP_REPLAY) ? F_REPLAY : F_NULL;
        end
        cur_seq   = rp_seq;
        cur_lost  = !link_active;
        cur_start = cyc;
      end
      if (beat_pre && !link_active) cur_lost = 1'b1;
      bc_valid = beat_pre;
      bc_idx   = beat_pre_idx;

      // Entry and exit of the transmitter
      if (!link_active) begin
        entry_left   = 0;
        take_blocked = 1'b0;
      end
      if (idle_req && link_active) begin
        entry_left   = PM_IDLE_FLITS;
        take_blocked = 1'b1;
        req_cycle    = cyc;
        if (req_count == 0) req_first = cyc;
        req_count++;
      end
      if (exit_done) begin
        take_blocked = 1'b0;
        if (done_count == 0) begin
          done_first  = cyc;
          first_cause = exit_cause;
        end
        done_count++;
      end
    end
    cyc++;
    if (cyc > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  // ==========================================================================
  // Round control
  // ==========================================================================

  task automatic start_round();
    rst_n       = 1'b0;
    link_active = 1'b0;
    pattern     = PAT_OFF;
    replay_all  = 1'b0;
    wr_valid    = '0;
    hdr_valid   = 1'b0;
    hdr_ack     = '0;
    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      written[p].delete();
      rx_ptr[p]  = 0;
      next_id[p] = 1;
    end
    rx_expected  = '0;
    data_ended   = 0;
    data_acked   = 0;
    acked_next   = '0;
    marked_valid = 1'b0;
    marked_seen  = 1'b0;
    req_count    = 0;
    done_count   = 0;
    ack_due.delete();
    ack_seq_q.delete();
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    pattern = PAT_FLIT;
    @(negedge clk);
    link_active = 1'b1;
  endtask

  // One cycle at the falling edge: writes end, acks are driven
  task automatic step();
    @(negedge clk);
    wr_valid   = '0;
    replay_all = 1'b0;
    drive_acks();
  endtask

  // Burst of packets of one to four slots over every protocol
  task automatic burst(int unsigned packets);
    for (int unsigned i = 0; i < packets; i++) begin
      write_packet(i % NUM_PROTOCOLS, 1 + (i * 7 + 3) % 4);
      step();
    end
  endtask

  function automatic bit all_delivered();
    for (int p = 0; p < NUM_PROTOCOLS; p++) if (rx_ptr[p] != written[p].size()) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Entry rounds
  // ==========================================================================

  // A reference round gives the decision cycle after a burst; each further
  // round repeats it and writes one slot so that it is offered in the
  // decision cycle plus an offset of -4 to +4.
  longint unsigned entries_at_decision = 0;
  longint unsigned entries_held_off = 0;
  longint unsigned chunk_exits = 0;

  task automatic entry_round(int unsigned phase, bit reference, int offset,
                             inout longint unsigned decision);
    longint unsigned base;
    longint unsigned limit;
    longint unsigned ready_at;
    int unsigned     p;
    start_round();
    repeat (2 + phase) step();
    base       = cyc;
    req_count  = 0;
    done_count = 0;
    burst(6);
    ready_at = base;
    if (!reference) begin
      ready_at = base + decision + longint'(offset);
      while (cyc + 1 < ready_at) step();
      p = int'(phase + offset + OFFSET_LOW) % NUM_PROTOCOLS;
      write_packet(p, 1);
      marked_slot  = written[p][$];
      marked_valid = 1'b1;
      step();
      checks++;
      if (!egr_valid[p] || cyc != ready_at)
        fail($sformatf("marked slot not offered in cycle %0d", ready_at));
    end

    // Until everything is delivered and acknowledged and the transmitter
    // has gone through one more entry and exit
    limit = cyc + 3000;
    while (cyc < limit && !(all_delivered() && data_acked == data_ended && done_count >= 1 &&
                            tx_state == PM_TX_ACTIVE && req_count >= 1 && req_cycle > ready_at))
    begin
      step();
    end
    if (cyc >= limit) fail("round did not settle");
    if (reference) begin
      decision = req_first - 1 - base;
      return;
    end

    // Offered in the decision cycle or earlier: no entry then. Offered
    // later: the entry goes ahead and the slot waits for the exit.
    checks++;
    if (offset <= 0) begin
      if (req_first == base + decision + 1)
        fail($sformatf("entry made with the slot at %0d", offset));
      entries_held_off++;
    end else begin
      if (req_first != base + decision + 1)
        fail($sformatf("no entry at the decision with the slot at +%0d", offset));
      else if (!marked_seen || marked_start < done_first)
        fail($sformatf("slot offered at +%0d sent before the exit", offset));
      else if (first_cause != PX_CHUNK)
        fail($sformatf("exit cause %s for the slot at +%0d", first_cause.name(), offset));
      entries_at_decision++;
      if (first_cause == PX_CHUNK) chunk_exits++;
    end
  endtask

  // ==========================================================================
  // Retrain at each beat offset of a flit
  // ==========================================================================

  longint unsigned retrains = 0;
  int unsigned     retrain_hits [8];

  task automatic retrain_at(int unsigned offset);
    bit          found;
    int unsigned idx;
    int unsigned waited;
    idx    = half ? offset / 2 : offset;
    found  = 1'b0;
    waited = 0;
    while (!found && waited < 400) begin
      @(posedge clk);
      found = beat_pre && beat_pre_idx == beat_idx_t'(idx) && link_active;
      step();
      waited++;
    end
    if (!found) begin
      fail($sformatf("no flit for a retrain at beat offset %0d", offset));
      return;
    end
    if (half && offset % 2 == 1) step();
    link_active = 1'b0;
    pattern     = PAT_TBLOCK;
    repeat (RETRAIN_CYCLES) step();
    pattern = PAT_FLIT;
    repeat (10) step();
    link_active = 1'b1;
    replay_all  = 1'b1;
    retrains++;
    retrain_hits[offset]++;
  endtask

  task automatic retrain_run(int unsigned rounds);
    longint unsigned limit;
    start_round();
    repeat (10) step();
    for (int unsigned r = 0; r < rounds; r++) begin
      // Traffic with gaps long enough for idle entries now and then
      for (int unsigned i = 0; i < 20 + r % 7; i++) begin
        if ($urandom % 3 != 0 && wr_ready[i%NUM_PROTOCOLS])
          write_packet(i % NUM_PROTOCOLS, 1 + $urandom % 4);
        step();
      end
      retrain_at(r % cycles_per_flit());
      if (r % 5 == 4) repeat (200) step();
    end
    limit = cyc + 5000;
    while (cyc < limit && !(all_delivered() && data_acked == data_ended)) step();
    for (int p = 0; p < NUM_PROTOCOLS; p++) begin
      if (rx_ptr[p] != written[p].size())
        fail($sformatf("protocol %0d delivered %0d of %0d slots", p, rx_ptr[p], written[p].size()));
    end
    for (int unsigned o = 0; o < cycles_per_flit(); o++) begin
      if (retrain_hits[o] == 0) fail($sformatf("no retrain at beat offset %0d", o));
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  initial begin
    int unsigned rounds;
    half     = $test$plusargs("half");
    sel_mode = $test$plusargs("sel");
    fec      = $test$plusargs("fec");
    rounds   = 0;
    void'($value$plusargs("retrains=%d", rounds));
    wr_count = '0;
    wr_slots = '0;
    wr_end   = '0;

    if (rounds != 0) begin
      retrain_run(rounds);
      $display("RESULT retrains %0d, lost flits %0d, duplicates %0d, IDLE flits %0d, checks %0d",
               retrains, lost_flits, duplicates, idle_flits, checks);
    end else begin
      for (int unsigned phase = 0; phase < cycles_per_flit(); phase++) begin
        longint unsigned decision;
        decision = 0;
        entry_round(phase, 1'b1, 0, decision);
        for (
            int offset = -int'(OFFSET_LOW); offset < int'(NUM_OFFSETS - OFFSET_LOW); offset++
        ) begin
          entry_round(phase, 1'b0, offset, decision);
        end
      end
      $display(
          "RESULT entries at the decision %0d, held off %0d, exits by chunk %0d, IDLE flits %0d, checks %0d",
          entries_at_decision, entries_held_off, chunk_exits, idle_flits, checks);
      if (entries_at_decision == 0 || entries_held_off == 0) fail("an outcome never occurred");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Simulation form of the proof's p_flit_acked: in ENTRY and IDLE no new
  // flit is in progress and every data flit is acknowledged
  a_flit_acked :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_active && (tx_state inside {PM_TX_ENTRY, PM_TX_IDLE}) |-> !flit_busy && !pm_unacked)
  else $error("tb_hsd_entry: data flit in progress or unacknowledged in %s", tx_state.name());

endmodule
