// ============================================================================
// tb_hsd_tx.sv : transmit lanes, flit schedule and low-power idle testbench
// ============================================================================

module tb_hsd_tx;
  import hsd_pkg::*;
  import hsd_tb_lfsr_pkg::*;

  import "DPI-C" function int unsigned hsd_zlib_crc32(
    input bit [2047:0] data,
    input int nbytes
  );

  localparam int unsigned LAST_BASE = BEAT_BYTES * (BEATS_PER_FLIT - 1);

  // Idle latencies from the specification, in cycles
  localparam int unsigned EXIT_TO_WORDS = 5;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  tx_pattern_e                      pattern;
  logic                             half;
  logic                             link_clear;
  logic                             link_active;
  lane_map_t                        tx_map;
  logic         [NUM_PROTOCOLS-1:0] egr_valid;
  logic         [NUM_PROTOCOLS-1:0] egr_take;
  logic                             egr_short;
  replay_mode_e                     rp_mode;
  logic                             beat_pre;
  beat_idx_t                        beat_pre_idx;
  logic                             new_beat_valid;
  beat_idx_t                        new_beat_idx;
  beat_t                            new_beat;
  logic                             new_flit_end;
  logic                             new_flit_data;
  flit_tags_t                       new_flit_tags;
  logic                             ack_valid;
  seq_t                             ack_seq;
  logic                             nak_req;
  logic                             nak_sent;
  logic                             nak_sel;
  seq_t                             rp_seq;
  cred_field_t                      cred_field;
  logic                             cred_taken;
  logic                             hdr_sent;
  data_words_t                      tx_logical;
  phy_words_t                       tx_pattern_word;
  logic                             pm_idle_req;
  logic                             pm_exit_req;
  pm_exit_t                         pm_exit_blocks;
  logic                             pm_idle_start;
  logic                             pm_exit_done;
  phy_mask_t                        elec_idle;
  logic                             hold;
  logic                             pm_flit_busy;
  logic                             test_enable;
  tx_pattern_e                      tx_pattern;

  hsd_tx u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_wrr_weight      ('0),
      .i_pattern         (pattern),
      .i_half            (half),
      .i_link_clear      (link_clear),
      .i_egr_valid       (egr_valid),
      .i_egr_more        ('1),
      .i_egr_count       ({NUM_PROTOCOLS{3'd4}}),
      .i_egr_slots       ('1),
      .o_egr_take        (egr_take),
      .o_egr_short       (egr_short),
      .i_rp_mode         (rp_mode),
      .i_rp_seq          (rp_seq),
      .i_rp_beat         ('1),
      .i_rp_tags         ('1),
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
      .o_hdr_sent        (hdr_sent),
      .o_tx_logical      (tx_logical),
      .o_tx_parity       (),
      .o_tx_pattern_word (tx_pattern_word),
      .o_tx_pattern      (tx_pattern),
      .i_nak_sel         (nak_sel),
      .i_link_active     (link_active),
      .i_tx_map          (tx_map),
      .i_fec             (1'b0),
      .i_parity_lane     ('1),
      .i_pm_idle_req     (pm_idle_req),
      .i_pm_exit_req     (pm_exit_req),
      .i_pm_exit_blocks  (pm_exit_blocks),
      .o_pm_idle_start   (pm_idle_start),
      .o_pm_exit_done    (pm_exit_done),
      .o_phy_tx_elec_idle(elec_idle),
      .i_hold            (hold),
      .o_pm_flit_busy    (pm_flit_busy),
      .i_test_enable     (test_enable)
  );

  // ==========================================================================
  // FEC twin
  // ==========================================================================

  // A second transmitter with FEC in effect takes the same inputs. Its lane
  // outputs must repeat those of the first one cycle later, its parity lane
  // is checked with the code written out below, and the rest of its outputs
  // must match the first in the same cycle.
  bit                              fec_on;
  bit                              fec_toggle;
  logic                            fec_now;
  lane_idx_t                       parity_lane;
  data_words_t                     fec_logical;
  word_t                           fec_parity;
  phy_words_t                      fec_pattern_word;
  tx_pattern_e                     fec_pattern;
  phy_mask_t                       fec_elec_idle;
  logic                            fec_idle_start;
  logic        [NUM_PROTOCOLS-1:0] fec_egr_take;
  logic                            fec_egr_short;
  logic                            fec_beat_pre;
  beat_idx_t                       fec_beat_pre_idx;
  logic                            fec_new_beat_valid;
  beat_t                           fec_new_beat;
  logic                            fec_new_flit_end;
  logic                            fec_cred_taken;
  logic                            fec_hdr_sent;
  logic                            fec_nak_sent;
  logic                            fec_exit_done;
  logic                            fec_flit_busy;

  hsd_tx u_fec (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_wrr_weight      ('0),
      .i_pattern         (pattern),
      .i_half            (half),
      .i_link_clear      (link_clear),
      .i_egr_valid       (egr_valid),
      .i_egr_more        ('1),
      .i_egr_count       ({NUM_PROTOCOLS{3'd4}}),
      .i_egr_slots       ('1),
      .o_egr_take        (fec_egr_take),
      .o_egr_short       (fec_egr_short),
      .i_rp_mode         (rp_mode),
      .i_rp_seq          (rp_seq),
      .i_rp_beat         ('1),
      .i_rp_tags         ('1),
      .o_beat_pre        (fec_beat_pre),
      .o_beat_pre_idx    (fec_beat_pre_idx),
      .o_new_beat_valid  (fec_new_beat_valid),
      .o_new_beat_idx    (),
      .o_new_beat        (fec_new_beat),
      .o_new_flit_end    (fec_new_flit_end),
      .o_new_flit_data   (),
      .o_new_flit_tags   (),
      .i_ack_valid       (ack_valid),
      .i_ack_seq         (ack_seq),
      .i_nak_req         (nak_req),
      .o_nak_sent        (fec_nak_sent),
      .i_cred_field      (cred_field),
      .o_cred_field_taken(fec_cred_taken),
      .o_hdr_sent        (fec_hdr_sent),
      .o_tx_logical      (fec_logical),
      .o_tx_parity       (fec_parity),
      .o_tx_pattern_word (fec_pattern_word),
      .o_tx_pattern      (fec_pattern),
      .i_nak_sel         (nak_sel),
      .i_link_active     (link_active),
      .i_tx_map          (tx_map),
      .i_fec             (fec_now),
      .i_parity_lane     (parity_lane),
      .i_pm_idle_req     (pm_idle_req),
      .i_pm_exit_req     (pm_exit_req),
      .i_pm_exit_blocks  (pm_exit_blocks),
      .o_pm_idle_start   (fec_idle_start),
      .o_pm_exit_done    (fec_exit_done),
      .o_phy_tx_elec_idle(fec_elec_idle),
      .i_hold            (hold),
      .o_pm_flit_busy    (fec_flit_busy),
      .i_test_enable     (test_enable)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  longint unsigned cycle = 0;
  longint unsigned watchdog = 100_000;
  int unsigned     errors = 0;
  longint unsigned checks = 0;
  int unsigned     cycles = 3000;
  int unsigned     idle_rounds = 0;
  int unsigned     fixed_blocks = 0;
  int unsigned     long_idle = 0;
  bit              drop_entry;
  bit              drop_idle;
  bit              drop_exit;
  bit              marker_due;
  bit              churn;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // ==========================================================================
  // Transmit map
  // ==========================================================================

  // Drawn from the lane map rules: at full width logical lane i sits on the
  // i-th good lane, at half width lanes 0 to 7 sit on the good lanes of one
  // half in order.
  int phy_of_logical[NUM_DATA_LANES];

  task automatic pick_map();
    bit good[NUM_PHY_LANES];
    int n;
    for (int p = 0; p < NUM_PHY_LANES; p++) good[p] = 1'b1;
    if (!half) begin
      // A full-width map with FEC needs 17 good lanes
      repeat ($urandom % (fec_on ? 2 : 3)) good[$urandom%NUM_PHY_LANES] = 1'b0;
      n = 0;
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (good[p] && n < NUM_DATA_LANES) begin
          phy_of_logical[n] = p;
          n++;
        end
      end
    end else begin
      int base;
      base = ($urandom % 2) ? 9 : 0;
      good[base+($urandom%9)] = 1'b0;
      n = 0;
      for (int p = base; p < base + 9; p++) begin
        if (good[p] && n < NUM_HALF_LANES) begin
          phy_of_logical[n] = p;
          n++;
        end
      end
      for (int l = NUM_HALF_LANES; l < NUM_DATA_LANES; l++) phy_of_logical[l] = 31;
    end
    for (int l = 0; l < NUM_DATA_LANES; l++) tx_map[l] = lane_idx_t'(phy_of_logical[l]);

    // Parity lane on the first good lane free of data, 16 or 17 at full width
    // and 8 or 17 at half width
    parity_lane = '1;
    for (int k = 1; k >= 0; k--) begin
      int candidate;
      bit used;
      candidate = (k == 1) ? NUM_PHY_LANES - 1 : (half ? NUM_HALF_LANES : NUM_DATA_LANES);
      used      = 1'b0;
      for (int l = 0; l < NUM_DATA_LANES; l++) if (phy_of_logical[l] == candidate) used = 1'b1;
      if (good[candidate] && !used) parity_lane = lane_idx_t'(candidate);
    end
    if (fec_on && parity_lane == '1) fail("no lane left for the parity lane");
  endtask

  // ==========================================================================
  // Idle model
  // ==========================================================================

  // The lane words of a cycle are normal, the pad after the last IDLE flit,
  // held (electrical idle on the PHY one cycle later) or exit block words.
  // The kind of the next cycle's words is decided at the end of each cycle.
  typedef enum int {
    SLOT_NORMAL,
    SLOT_PAD,
    SLOT_HELD,
    SLOT_BLOCK
  } slot_e;

  slot_e           slot_now = SLOT_NORMAL;
  slot_e           slot_next = SLOT_NORMAL;
  slot_e           slot_prev = SLOT_NORMAL;
  int unsigned     entry_left = 0;
  flit_hdr_t       idle_hdr;
  cred_field_t     idle_cred;
  bit              sleep_decided = 1'b0;
  bit              asleep = 1'b0;
  bit              pad_due = 1'b0;
  bit              exiting = 1'b0;
  bit              marker_next = 1'b0;
  bit              exit_flit_due = 1'b0;
  bit              reframe_after_flit = 1'b0;
  longint unsigned exit_slot = 0;
  int unsigned     exit_words = 0;
  int unsigned     block_pos = 0;
  int unsigned     blocks_now = 0;
  bit              elec_prev = 1'b0;
  data_words_t     logical_prev;

  // Counts that show the idle checks ran
  longint unsigned idle_reqs = 0;
  longint unsigned idle_flits = 0;
  longint unsigned sleeps = 0;
  longint unsigned held_cycles = 0;
  longint unsigned exits = 0;
  longint unsigned block_words = 0;
  longint unsigned exit_markers = 0;
  longint unsigned exit_flits = 0;
  longint unsigned exit_dones = 0;
  longint unsigned drops = 0;
  longint unsigned reframes = 0;
  bit              after_exit_marker = 1'b0;

  function automatic int unsigned blocks_taken(int unsigned asked);
    return (asked < PM_EXIT_MIN) ? PM_EXIT_MIN : asked;
  endfunction

  function automatic word_t block_word(int unsigned p, int unsigned pos, int unsigned blocks,
                                       lfsr_t state);
    int unsigned w;
    w = pos % TBLOCK_WORDS;
    if (w == 0) return COMMA_WORD;
    if (w == 1) return {TBLOCK_TAG, 5'(p), 8'(blocks - 1 - pos / TBLOCK_WORDS)};
    return ref_word(state);
  endfunction

  // ==========================================================================
  // Pattern model
  // ==========================================================================

  // The PRBS generators start from their seeds at reset and advance one word
  // per cycle, and hold while the words are held. A training block starts at
  // word 0 with count 0 whenever the pattern turns to training blocks.
  lfsr_t       prbs         [NUM_PHY_LANES];
  phy_words_t  exp_pattern;
  int unsigned tb_word = 0;
  int unsigned tb_count = 0;

  task automatic pattern_model();
    if (slot_next == SLOT_HELD) begin
      exp_pattern = tx_pattern_word;
      return;
    end
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      word_t prbs_word;
      prbs_word = ref_word(prbs[p]);
      if (slot_next == SLOT_BLOCK) begin
        exp_pattern[p] = block_word(p, block_pos, blocks_now, prbs[p]);
      end else begin
        unique case (pattern)
          PAT_OFF:  exp_pattern[p] = '0;
          PAT_PRBS: exp_pattern[p] = prbs_word;
          PAT_FLIT: exp_pattern[p] = prbs_word;
          default: begin
            if (tb_word == 0) exp_pattern[p] = COMMA_WORD;
            else if (tb_word == 1) exp_pattern[p] = {TBLOCK_TAG, 5'(p), 8'(tb_count)};
            else exp_pattern[p] = prbs_word;
          end
        endcase
      end
      prbs[p] = ref_advance(prbs[p]);
    end
    if (pattern == PAT_TBLOCK) begin
      tb_word++;
      if (tb_word == TBLOCK_WORDS) begin
        tb_word  = 0;
        tb_count = (tb_count + 1) % 256;
      end
    end else begin
      tb_word  = 0;
      tb_count = 0;
    end
  endtask

  // ==========================================================================
  // Electrical idle
  // ==========================================================================

  // The lane map adds one register, so a held lane word is on the PHY one
  // cycle later, and electrical idle covers exactly those cycles.
  task automatic elec_check();
    bit elec;
    checks++;
    if (elec_idle != '0 && elec_idle != '1) fail("electrical idle differs between lanes");
    elec = elec_idle[0];
    if (elec != (slot_prev == SLOT_HELD)) begin
      fail($sformatf("electrical idle %0b, expected %0b", elec, slot_prev == SLOT_HELD));
    end
    if (pm_idle_start != (elec && !elec_prev)) fail("idle start not in the first idle cycle");
    if (elec) held_cycles++;
    if (elec && !elec_prev) sleeps++;
    elec_prev = elec;
  endtask

  // The pad after the last IDLE flit is the zero word of every logical lane
  task automatic pad_check();
    checks++;
    if (tx_logical != '0) fail("pad word after the last IDLE flit not zero");
  endtask

  // Held lane words repeat the words before them
  task automatic held_check();
    checks++;
    if (tx_logical != logical_prev) fail("logical lane word changed during electrical idle");
  endtask

  // Exit blocks on every physical lane, through the map on mapped lanes
  task automatic block_check();
    for (int l = 0; l < NUM_DATA_LANES; l++) begin
      word_t expected;
      if (phy_of_logical[l] < NUM_PHY_LANES) expected = exp_pattern[phy_of_logical[l]];
      else expected = '0;
      if (tx_logical[l] != expected) begin
        fail($sformatf("logical lane %0d exit word %h, expected %h", l, tx_logical[l], expected));
      end
    end
    checks++;
    block_words++;
  endtask

  // ==========================================================================
  // Flit lane monitor
  // ==========================================================================

  typedef struct {
    logic [31:0] hdr;
    logic [31:0] cred;
    bit          idle;
    bit          last_idle;
  } flit_rec_t;

  lfsr_t                    scr                    [NUM_DATA_LANES];
  bit                       framed = 1'b0;
  int unsigned              pos = 0;
  int unsigned              flits_since = 0;
  logic            [2047:0] flit;
  longint unsigned          flits = 0;
  longint unsigned          markers = 0;
  longint unsigned          first_marker_delay = 0;
  longint unsigned          flit_start = 0;
  flit_rec_t                exp_q                  [             $];
  bit                       running = 1'b0;
  tx_pattern_e              pattern_d = PAT_OFF;
  longint unsigned          quiet_until = 0;
  bit                       idle_flit_done = 1'b0;

  function automatic int unsigned lanes_on();
    return half ? NUM_HALF_LANES : NUM_DATA_LANES;
  endfunction

  task automatic flit_monitor();
    bit all_marker;
    all_marker = 1'b1;
    idle_flit_done = 1'b0;
    for (int l = 0; l < int'(lanes_on()); l++) if (tx_logical[l] != MARKER_WORD) all_marker = 1'b0;
    for (int l = int'(lanes_on()); l < NUM_DATA_LANES; l++) begin
      if (tx_logical[l] != '0) fail($sformatf("unused logical lane %0d not zero", l));
    end

    // A link clear abandons the flit on the lanes
    if (link_clear) quiet_until = cycle + 2;
    if (link_clear || cycle < quiet_until) begin
      framed = 1'b0;
      return;
    end
    if (pattern_d != PAT_FLIT) begin
      framed = 1'b0;
      if (tx_logical != '0) fail("logical lanes not zero outside flit mode");
      return;
    end
    if (slot_now == SLOT_PAD) begin
      pad_check();
      return;
    end
    if (slot_now == SLOT_HELD) begin
      held_check();
      return;
    end
    if (slot_now == SLOT_BLOCK) begin
      block_check();
      return;
    end
    if (marker_next) begin
      marker_next = 1'b0;
      checks++;
      if (!all_marker) fail("marker missing after the exit blocks");
      exit_markers++;
      after_exit_marker = 1'b1;
      pos               = 0;
      flits_since       = 0;
      markers++;
      for (int l = 0; l < NUM_DATA_LANES; l++) scr[l] = ref_seed(l);
      return;
    end
    if (!framed) begin
      if (all_marker) begin
        framed      = 1'b1;
        pos         = 0;
        flits_since = 0;
        markers++;
        for (int l = 0; l < NUM_DATA_LANES; l++) scr[l] = ref_seed(l);
        if (first_marker_delay == 0) first_marker_delay = cycle - flit_start;
        exp_q.delete();
      end else if (tx_logical != '0) begin
        fail("flit lanes busy before the first marker");
      end
      return;
    end
    if (pos == 0 && flits_since == MARKER_INTERVAL) begin
      if (!all_marker) fail("marker missing");
      markers++;
      flits_since = 0;
      for (int l = 0; l < NUM_DATA_LANES; l++) scr[l] = ref_seed(l);
      return;
    end

    for (int l = 0; l < int'(lanes_on()); l++) begin
      int unsigned b;
      b = half ? 64 * (pos / 2) + 32 * (pos % 2) + 4 * l : 64 * pos + 4 * l;
      flit[8*b+:32] = tx_logical[l] ^ ref_word(scr[l]);
      scr[l] = ref_advance(scr[l]);
    end
    pos++;
    if (pos == (half ? 8 : 4)) begin
      logic [2047:0] bytes;
      pos = 0;
      flits++;
      flits_since++;
      checks++;
      if (flit[8*LAST_BASE-1:0] != '0 || flit[8*LAST_BASE+:8*HDR_BYTE] != '0) begin
        fail("null flit with payload");
      end
      bytes = flit;
      if (flit[8*(LAST_BASE+CRC0_BYTE)+:32] != hsd_zlib_crc32(bytes, 128)) fail("CRC0 wrong");
      bytes = flit >> 1024;
      if (flit[8*(LAST_BASE+CRC1_BYTE)+:32] != hsd_zlib_crc32(bytes, 120)) fail("CRC1 wrong");
      if (after_exit_marker) begin
        exit_flits++;
        after_exit_marker = 1'b0;
      end
      if (exp_q.size() == 0) begin
        fail("flit without a beat 3 slot");
      end else begin
        flit_rec_t r;
        r = exp_q.pop_front();
        if (flit[8*(LAST_BASE+HDR_BYTE)+:32] != r.hdr) begin
          fail($sformatf("header %h, expected %h", flit[8*(LAST_BASE+HDR_BYTE)+:32], r.hdr));
        end
        if (flit[8*(LAST_BASE+CRED_BYTE)+:32] != r.cred) fail("credit field wrong");
        if (r.idle) idle_flits++;
        idle_flit_done = r.last_idle;
      end
      if (reframe_after_flit) begin
        reframe_after_flit = 1'b0;
        framed = 1'b0;
        reframes++;
      end
    end
  endtask

  // ==========================================================================
  // Beat schedule and header checks
  // ==========================================================================

  bit              pre_d = 1'b0;
  beat_idx_t       pre_idx_d = '0;
  bit              clear_d = 1'b0;
  longint unsigned last_pre = 0;
  beat_idx_t       next_idx = '0;
  bit              in_flit = 1'b0;
  seq_t            flit_seq = '0;
  bit              flit_idle = 1'b0;
  bit              flit_last_idle = 1'b0;
  bit              decide_half = 1'b0;
  bit              no_flits = 1'b0;

  // Decision of the second IDLE flit, in the last cycle of its schedule
  task automatic sleep_decision();
    sleep_decided = link_active;
    if (!link_active) return;
    if (asleep || exiting) fail("sleep decided twice");
    no_flits = 1'b1;
  endtask

  task automatic schedule_check();
    bit        hdr_due;
    bit        idle_take;
    bit        flit_start;
    flit_rec_t r;

    // Beat pre pulses in index order, one cycle or two apart inside a flit
    if (beat_pre) begin
      checks++;
      if (beat_pre_idx != next_idx)
        fail($sformatf("beat pre %0d, expected %0d", beat_pre_idx, next_idx));
      if (in_flit && beat_pre_idx != 2'd0 && cycle - last_pre != (half ? 2 : 1)) begin
        fail("beat pre spacing wrong inside a flit");
      end
      next_idx = beat_pre_idx + 1'b1;
      in_flit  = (beat_pre_idx != 2'd3);
      last_pre = cycle;
      if (no_flits && !(beat_pre_idx == 2'd0 && exit_flit_due)) fail("flit started during idle");
    end else if (in_flit && !link_clear && cycle - last_pre > (half ? 2 : 1)) begin
      fail("flit stopped before its last beat");
      in_flit = 1'b0;
    end
    if (link_clear) begin
      in_flit  = 1'b0;
      next_idx = '0;
    end

    // The second IDLE flit decides in the cycle of its last pre pulse, or
    // the one after at half width
    if (decide_half) begin
      decide_half = 1'b0;
      sleep_decision();
    end
    if (beat_pre && beat_pre_idx == 2'd3 && flit_last_idle && !link_clear) begin
      if (half) decide_half = 1'b1;
      else sleep_decision();
    end

    // Beat 3 takes the header and credit field, except in IDLE flits, whose
    // fields were taken at the entry request. A link clear in the cycle of
    // its pre pulse drops the beat.
    hdr_due   = pre_d && pre_idx_d == 2'd3 && !clear_d;
    idle_take = pm_idle_req && link_active;
    if (cred_taken != ((hdr_due && !flit_idle) || idle_take)) begin
      fail("credit field taken outside beat 3 and the entry request");
    end
    if (hdr_sent != cred_taken) fail("header sent differs from credit field taken");
    if (nak_sent != (cred_taken && nak_req)) fail("NAK sent does not follow the header");
    if (hdr_due) begin
      flit_hdr_t h;
      if (flit_idle) begin
        h      = idle_hdr;
        r.cred = idle_cred;
      end else begin
        h           = '0;
        h.ack_valid = ack_valid;
        h.ack       = ack_valid ? ack_seq : '0;
        h.nak       = nak_req;
        h.sel       = nak_req && nak_sel;
        h.hold      = hold;
        r.cred      = cred_field;
      end
      h.idle      = flit_idle;
      // Every flit here is a null flit numbered with the next new number
      h.seq       = flit_seq;
      r.hdr       = h;
      r.idle      = flit_idle;
      r.last_idle = flit_last_idle;
      exp_q.push_back(r);
    end
    if (egr_take != '0 || new_beat_valid) fail("a null or IDLE flit took a chunk");
    if (pm_flit_busy) fail("flit busy without a chunk taken");

    // At full width a flit starts in the cycle that closes the one before
    flit_start = beat_pre && beat_pre_idx == 2'd0;
    if (pm_exit_done != (flit_start && exit_flit_due))
      fail("exit done not at the first flit start");
    if (pm_exit_done) exit_dones++;
    if (flit_start) begin
      if (exit_flit_due) no_flits = 1'b0;
      exit_flit_due  = 1'b0;
      flit_seq       = rp_seq;
      flit_idle      = (entry_left > 0) && link_active;
      flit_last_idle = flit_idle && entry_left == 1;
      if (flit_idle) entry_left--;
    end

    // The entry request latches the fields of both IDLE flits
    if (idle_take) begin
      idle_reqs++;
      entry_left         = PM_IDLE_FLITS;
      idle_hdr           = '0;
      idle_hdr.ack_valid = ack_valid;
      idle_hdr.ack       = ack_valid ? ack_seq : '0;
      idle_hdr.nak       = nak_req;
      idle_hdr.sel       = nak_req && nak_sel;
      idle_cred          = cred_field;
    end
    pre_d     = beat_pre;
    pre_idx_d = beat_pre_idx;
    clear_d   = link_clear;
  endtask

  // ==========================================================================
  // Next cycle's lane words
  // ==========================================================================

  task automatic slot_advance();
    if (pm_exit_req && link_active) begin
      if (!asleep) fail("exit request outside idle");
      exit_slot     = cycle + EXIT_TO_WORDS;
      blocks_now    = blocks_taken(pm_exit_blocks);
      exit_words    = TBLOCK_WORDS * blocks_now;
      exit_flit_due = 1'b1;
      exits++;
    end

    // Leaving the active state ends entry, idle and exit at once
    if (!link_active) begin
      if (entry_left > 0 || sleep_decided || asleep || exiting || marker_next) drops++;
      entry_left    = 0;
      exit_flit_due = 1'b0;
      no_flits      = 1'b0;
      if (sleep_decided && !asleep && !exiting) begin
        if (idle_flit_done) begin
          framed = 1'b0;
          reframes++;
        end else begin
          reframe_after_flit = 1'b1;
        end
      end
      if (asleep || exiting || marker_next) begin
        framed = 1'b0;
        reframes++;
      end
      sleep_decided = 1'b0;
      asleep        = 1'b0;
      pad_due       = 1'b0;
      exiting       = 1'b0;
      marker_next   = 1'b0;
    end

    if (sleep_decided && idle_flit_done) begin
      sleep_decided = 1'b0;
      asleep        = 1'b1;
      pad_due       = 1'b1;
    end
    if (asleep && exit_words > 0 && cycle + 1 == exit_slot) begin
      asleep    = 1'b0;
      exiting   = 1'b1;
      block_pos = 0;
    end else if (exiting) begin
      block_pos++;
      if (block_pos == exit_words) begin
        exiting     = 1'b0;
        exit_words  = 0;
        marker_next = 1'b1;
      end
    end

    slot_prev = slot_now;
    if (asleep && pad_due) begin
      slot_next = SLOT_PAD;
      pad_due   = 1'b0;
    end else if (asleep) slot_next = SLOT_HELD;
    else if (exiting) slot_next = SLOT_BLOCK;
    else slot_next = SLOT_NORMAL;
  endtask


  // ==========================================================================
  // Lane FEC reference
  // ==========================================================================

  // Reed-Solomon code over GF(2^8) with p(x) = x^8 + x^4 + x^3 + x^2 + 1 and
  // g(x) = (x + 1)(x + alpha). Data symbol k sits at position k + 2.
  function automatic logic [7:0] gf_times(logic [7:0] a, logic [7:0] b);
    logic [7:0] product;
    product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= a;
      a = {a[6:0], 1'b0} ^ (a[7] ? 8'h1D : 8'h00);
    end
    return product;
  endfunction

  // Check symbols c0 (low byte) and c1 of one codeword
  function automatic logic [15:0] rs_checks(logic [31:0][7:0] data, int unsigned count);
    logic [7:0] sum;
    logic [7:0] weighted;
    logic [7:0] power;
    logic [7:0] check0;
    logic [7:0] check1;
    sum      = '0;
    weighted = '0;
    power    = 8'h04;
    for (int unsigned k = 0; k < count; k++) begin
      sum ^= data[k];
      weighted ^= gf_times(data[k], power);
      power = gf_times(power, 8'h02);
    end
    check1 = gf_times(sum ^ weighted, 8'hF4);
    check0 = sum ^ check1;
    return {check1, check0};
  endfunction

  // Codeword w takes byte 2 (k % 2) + w of lane k / 2 as data symbol k, and
  // its checks go to bytes w and 2 + w of the parity word.
  function automatic word_t rs_parity(data_words_t words, bit half_width);
    word_t parity;
    for (int w = 0; w < 2; w++) begin
      logic [31:0][7:0] data;
      logic [15:0]      checks;
      for (int k = 0; k < 32; k++) data[k] = words[k/2][8*(2*(k%2)+w)+:8];
      checks             = rs_checks(data, half_width ? 16 : 32);
      parity[8*w+:8]     = checks[7:0];
      parity[8*(2+w)+:8] = checks[15:8];
    end
    return parity;
  endfunction

  // The examples of the code's definition
  task automatic rs_self_check();
    logic [31:0][7:0] data;
    data    = '0;
    data[0] = 8'h01;
    if (rs_checks(data, 32) != 16'h0302 || rs_checks(data, 16) != 16'h0302)
      fail("reference code: symbol 0 example");
    for (int k = 0; k < 32; k++) data[k] = 8'(k + 1);
    if (rs_checks(data, 32) != 16'h0020) fail("reference code: ramp example, 34 symbols");
    if (rs_checks(data, 16) != 16'h7161) fail("reference code: ramp example, 18 symbols");
    data = '1;
    if (rs_checks(data, 32) != 16'hBFBF) fail("reference code: all-ones example, 34 symbols");
    if (rs_checks(data, 16) != 16'h9898) fail("reference code: all-ones example, 18 symbols");
    data     = '0;
    data[31] = 8'h01;
    if (rs_checks(data, 32) != 16'hE9E8) fail("reference code: last symbol example");
    checks++;
  endtask

  // ==========================================================================
  // FEC twin checks
  // ==========================================================================

  // Cycles whose words on tx_logical carry a beat, from the beat pre pulses:
  // three cycles after the beat cycle, and one more for the upper half.
  bit              data_due               [longint unsigned];
  bit              fec_prev = 1'b0;
  int unsigned     fec_steady = 0;
  bit              rst_prev = 1'b0;
  word_t           parity_due;
  bit              parity_known = 1'b0;
  data_words_t     off_logical_prev;
  phy_words_t      off_pattern_word_prev;
  tx_pattern_e     pattern_prev = PAT_OFF;
  bit              off_elec_prev = 1'b0;
  bit              off_start_prev = 1'b0;
  longint unsigned fec_compares = 0;
  longint unsigned coded_cycles = 0;
  longint unsigned parity_markers = 0;
  longint unsigned parity_blocks = 0;
  longint unsigned fec_held = 0;
  longint unsigned fec_switches = 0;

  task automatic fec_check();
    bit all_marker;
    bit coded;

    // Outputs away from the lanes are those of the first transmitter
    checks++;
    if ({fec_egr_take, fec_egr_short, fec_beat_pre, fec_beat_pre_idx, fec_new_beat_valid,
         fec_new_beat, fec_new_flit_end, fec_cred_taken, fec_hdr_sent, fec_nak_sent, fec_exit_done,
         fec_flit_busy} != {egr_take, egr_short, beat_pre, beat_pre_idx, new_beat_valid, new_beat,
         new_flit_end, cred_taken, hdr_sent, nak_sent, pm_exit_done, pm_flit_busy}) begin
      fail("FEC twin differs from the first transmitter away from the lanes");
    end
    if (tx_pattern != pattern) fail("pattern to the lane map not i_pattern without FEC");

    // Lane outputs, one cycle late with FEC. The first cycle after a change
    // of FEC is not checked, and the end of a reset counts as a change
    // because the registered FEC flag is clear in reset. Nor is the scan
    // check, after which the FEC stage holds the word before the one that
    // the lane stage holds.
    if (fec_now != fec_prev) fec_switches++;
    if (fec_now != fec_prev || !rst_n || !rst_prev) fec_steady = 0;
    else if (fec_steady < 2) fec_steady++;
    if (running && rst_prev && fec_steady >= 2) begin
      fec_compares++;
      if (fec_now) begin
        if (fec_logical != off_logical_prev) fail("FEC lane words not the plain words delayed");
        if (fec_pattern_word != off_pattern_word_prev) fail("FEC pattern words not delayed");
        if (fec_pattern != pattern_prev) fail("FEC pattern to the lane map not delayed");
        if (fec_elec_idle[0] != off_elec_prev || fec_elec_idle != {NUM_PHY_LANES{fec_elec_idle[0]}})
          fail($sformatf("FEC electrical idle %0b, expected %0b", fec_elec_idle[0], off_elec_prev));
        if (fec_idle_start != off_start_prev) fail("FEC idle start not delayed");
        if (fec_elec_idle[0]) fec_held++;
        if (parity_known && fec_parity != parity_due) begin
          fail($sformatf("parity word %h, expected %h", fec_parity, parity_due));
        end
      end else begin
        if (fec_logical != tx_logical || fec_pattern_word != tx_pattern_word ||
            fec_pattern != tx_pattern || fec_elec_idle != elec_idle)
          fail("lane outputs differ with FEC off");
      end
    end

    // Parity due one cycle after the plain words of this cycle
    all_marker = 1'b1;
    for (int l = 0; l < int'(lanes_on()); l++) if (tx_logical[l] != MARKER_WORD) all_marker = 1'b0;
    coded = data_due.exists(cycle);
    if (coded) data_due.delete(cycle);
    parity_known = rst_n && rst_prev;
    if (pattern_d != PAT_FLIT) begin
      parity_due = '0;
    end else if (coded) begin
      parity_due = rs_parity(tx_logical, half);
      coded_cycles++;
    end else if (all_marker) begin
      parity_due = MARKER_WORD;
      parity_markers++;
    end else if (slot_now == SLOT_BLOCK) begin
      parity_due = exp_pattern[parity_lane];
      parity_blocks++;
    end else begin
      parity_due = '0;
    end

    // Beats under way, cut by a link clear or a reset
    if (!rst_n) data_due.delete();
    if (link_clear) begin
      longint unsigned cut[$];
      foreach (data_due[c]) if (c >= cycle + 2) cut.push_back(c);
      foreach (cut[i]) data_due.delete(cut[i]);
    end
    if (rst_n && beat_pre && !link_clear) begin
      data_due[cycle+4] = 1'b1;
      if (half) data_due[cycle+5] = 1'b1;
    end

    fec_prev              = fec_now;
    rst_prev              = rst_n;
    off_logical_prev      = tx_logical;
    off_pattern_word_prev = tx_pattern_word;
    pattern_prev          = pattern;
    off_elec_prev         = elec_idle[0];
    off_start_prev        = pm_idle_start;
  endtask

  // ==========================================================================
  // Clocked processes
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) $fatal(1, "watchdog: no end after %0d cycles", watchdog);
    if (fec_on) fec_check();
    if (!rst_n) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) prbs[p] = ref_seed(p);
      exp_pattern        = '0;
      tb_word            = 0;
      tb_count           = 0;
      in_flit            = 1'b0;
      next_idx           = '0;
      pre_d              = 1'b0;
      decide_half        = 1'b0;
      framed             = 1'b0;
      entry_left         = 0;
      flit_idle          = 1'b0;
      flit_last_idle     = 1'b0;
      sleep_decided      = 1'b0;
      asleep             = 1'b0;
      pad_due            = 1'b0;
      exiting            = 1'b0;
      marker_next        = 1'b0;
      exit_flit_due      = 1'b0;
      no_flits           = 1'b0;
      exit_words         = 0;
      reframe_after_flit = 1'b0;
      slot_now           = SLOT_NORMAL;
      slot_next          = SLOT_NORMAL;
      slot_prev          = SLOT_NORMAL;
      elec_prev          = 1'b0;
      if (elec_idle != '0) fail("electrical idle during reset");
    end else begin
      checks++;
      if (running && tx_pattern_word != exp_pattern) begin
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          if (tx_pattern_word[p] != exp_pattern[p]) begin
            fail($sformatf(
                 "lane %0d pattern word %h, expected %h", p, tx_pattern_word[p], exp_pattern[p]));
          end
        end
      end
      if (running) begin
        elec_check();
        flit_monitor();
        schedule_check();
      end
      slot_advance();
      pattern_model();
      slot_now = slot_next;
    end
    pattern_d    = pattern;
    logical_prev = tx_logical;
  end

  // Inputs change at the falling edge. With churn every header and credit
  // input changes in every cycle.
  always @(negedge clk) begin
    if (churn) begin
      ack_valid  = !ack_valid;
      ack_seq    = ack_seq + 8'(1 + $urandom % 255);
      nak_req    = !nak_req;
      nak_sel    = !nak_sel;
      cred_field = cred_field ^ cred_field_t'(1 + $urandom % 32'hFFFF_FFFE);
      hold       = !hold;
    end else begin
      if ($urandom % 32 == 0) hold = !hold;
      if (cred_taken || $urandom % 7 == 0) cred_field = cred_field_t'($urandom);
      ack_valid = ($urandom % 4) != 0;
      ack_seq   = 8'($urandom);
      if ($urandom % 16 == 0) nak_req = !nak_req;
      if (nak_sent) nak_req = 1'b0;
      nak_sel = $urandom % 2;
    end
    rp_seq = seq_t'($urandom);
    // An IDLE flit must stay null whatever the replay unit offers. The
    // delay lets the main sequence change the link state first.
    #1 rp_mode = (entry_left > 0 && link_active) ? RP_NEW : RP_NULL;
  end

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  task automatic run_pattern(tx_pattern_e p, int unsigned n);
    pattern     = p;
    link_active = (p == PAT_FLIT);
    if (p == PAT_FLIT) flit_start = cycle;
    repeat (n) @(negedge clk);
  endtask

  // Link leaves the active state: flits go on for a while, as in a retrain,
  // then training blocks and a new link-up
  task automatic link_drop();
    link_active = 1'b0;
    repeat (60 + $urandom % 200) @(negedge clk);
    run_pattern(PAT_TBLOCK, 40 + $urandom % 20);
    run_pattern(PAT_FLIT, 200);
  endtask

  task automatic wait_cycles_or_drop(int unsigned n, bit drop);
    int unsigned at;
    at = drop ? $urandom % (n + 1) : n + 1;
    for (int unsigned i = 0; i <= n; i++) begin
      if (i == at) begin
        link_drop();
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic idle_round(int unsigned round);
    int unsigned     blocks;
    int unsigned     hold;
    int unsigned     flit_cycles;
    longint unsigned timeout;

    flit_cycles = half ? 8 : 4;
    blocks = (fixed_blocks != 0 || $test$plusargs("exit_blocks")) ? fixed_blocks :
        PM_EXIT_MIN + $urandom % (16 - PM_EXIT_MIN);
    hold = (long_idle != 0) ? long_idle - $urandom % 64 : PM_MIN_HOLD + $urandom % 300;

    // Active time, or entry timed so that a marker falls due at the IDLE flits
    if (marker_due) begin
      int unsigned target;
      target  = MARKER_INTERVAL - 1 - round % 8;
      timeout = cycle + 4 * MARKER_INTERVAL * flit_cycles;
      while (!(framed && flits_since == target) && cycle < timeout) @(negedge clk);
    end else begin
      repeat (20 + $urandom % 600) @(negedge clk);
    end

    pm_idle_req = 1'b1;
    @(negedge clk);
    pm_idle_req = 1'b0;
    if (drop_entry && round % 2 == 1) begin
      wait_cycles_or_drop(2 * flit_cycles + 12, 1'b1);
      return;
    end

    // Hold electrical idle for the minimum hold and more
    timeout = cycle + 4 * flit_cycles + 40;
    while (!elec_idle[0] && cycle < timeout) @(negedge clk);
    if (!elec_idle[0]) begin
      fail("no electrical idle after the IDLE flits");
      return;
    end
    if (drop_idle && round % 2 == 1) begin
      wait_cycles_or_drop(hold, 1'b1);
      return;
    end
    repeat (hold) @(negedge clk);

    pm_exit_blocks = pm_exit_t'(blocks);
    pm_exit_req    = 1'b1;
    @(negedge clk);
    pm_exit_req = 1'b0;
    if (drop_exit && round % 2 == 1) begin
      wait_cycles_or_drop(TBLOCK_WORDS * blocks_taken(blocks) + 12, 1'b1);
      return;
    end
    timeout = cycle + TBLOCK_WORDS * 16 + 40;
    while (!pm_exit_done && cycle < timeout) @(negedge clk);
    if (!pm_exit_done) fail("no exit done after the exit blocks");
    @(negedge clk);
  endtask

  task automatic scan_check();
    phy_words_t      seen;
    phy_words_t      fec_seen;
    int unsigned     moved;
    int unsigned     fec_moved;
    longint unsigned timeout;
    run_pattern(PAT_FLIT, 200);
    running     = 1'b0;
    pm_idle_req = 1'b1;
    @(negedge clk);
    pm_idle_req = 1'b0;
    timeout     = cycle + 200;
    while (!elec_idle[0] && cycle < timeout) @(negedge clk);
    if (!elec_idle[0]) fail("no electrical idle before the scan check");
    for (int unsigned phase = 0; phase < 3; phase++) begin
      test_enable = (phase == 1);
      @(negedge clk);
      seen      = tx_pattern_word;
      fec_seen  = fec_pattern_word;
      moved     = 0;
      fec_moved = 0;
      repeat (8) begin
        @(negedge clk);
        checks++;
        if (tx_pattern_word != seen) moved++;
        if (fec_pattern_word != fec_seen) fec_moved++;
        seen     = tx_pattern_word;
        fec_seen = fec_pattern_word;
      end
      if (phase == 1 && moved != 8) fail("lane clock stopped in scan test mode");
      if (phase != 1 && moved != 0) fail("lane clock ran in idle outside scan test mode");
      if (fec_on && phase == 1 && fec_moved != 8) fail("FEC stage stopped in scan test mode");
      if (fec_on && phase != 1 && fec_moved != 0)
        fail("FEC stage ran in idle outside scan test mode");
    end
    link_active = 1'b0;
    repeat (4) @(negedge clk);
    if (elec_idle != '0) fail("electrical idle kept after the link left the active state");
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("idle_rounds=%d", idle_rounds));
    void'($value$plusargs("exit_blocks=%d", fixed_blocks));
    void'($value$plusargs("long_idle=%d", long_idle));
    half       = $test$plusargs("half");
    fec_on     = $test$plusargs("fec");
    fec_toggle = $test$plusargs("fec_toggle");
    fec_now    = fec_on;
    fec_prev   = fec_on;
    drop_entry = $test$plusargs("drop_entry");
    drop_idle  = $test$plusargs("drop_idle");
    drop_exit  = $test$plusargs("drop_exit");
    marker_due = $test$plusargs("marker_due");
    churn      = idle_rounds > 0;
    watchdog   = 100_000 + longint'(idle_rounds) * (longint'(long_idle) + 6000);
    pick_map();
    rst_n          = 1'b0;
    link_clear     = 1'b0;
    link_active    = 1'b0;
    pattern        = PAT_OFF;
    nak_req        = 1'b0;
    nak_sel        = 1'b0;
    ack_valid      = 1'b0;
    ack_seq        = '0;
    cred_field     = '0;
    rp_mode        = RP_NULL;
    pm_idle_req    = 1'b0;
    pm_exit_req    = 1'b0;
    pm_exit_blocks = pm_exit_t'(PM_EXIT_DEFAULT);
    hold           = 1'b0;
    test_enable    = 1'b0;
    egr_valid      = (idle_rounds > 0) ? '1 : '0;
    repeat (8) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    if (fec_on) rs_self_check();

    run_pattern(PAT_OFF, 20);
    run_pattern(PAT_PRBS, 100);
    run_pattern(PAT_TBLOCK, 100);
    run_pattern(PAT_FLIT, cycles);

    for (int unsigned round = 0; round < idle_rounds; round++) idle_round(round);
    if (idle_rounds > 0) repeat (100) @(negedge clk);

    // Training blocks in the middle of a flit, then flits again. FEC may
    // change during training, as in lane repair.
    if (fec_toggle) begin
      run_pattern(PAT_TBLOCK, 20);
      fec_now = 1'b0;
      repeat (30) @(negedge clk);
      fec_now = 1'b1;
    end
    run_pattern(PAT_TBLOCK, 37 + $urandom % 8);
    run_pattern(PAT_FLIT, 400 + $urandom % 8);

    // Link clear in the middle of a flit, with the link out of the active
    // state as at a link-down
    link_active = 1'b0;
    @(negedge clk);
    link_clear = 1'b1;
    @(negedge clk);
    link_clear = 1'b0;
    repeat (4) @(negedge clk);
    link_active = 1'b1;
    repeat (300 + $urandom % 8) @(negedge clk);

    // Reset under flits, flits right after it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_pattern(PAT_FLIT, 300);
    run_pattern(PAT_PRBS, 50);

    // Scan test mode passes the lane clock in idle, so the PRBS lanes move
    if (idle_rounds > 0) scan_check();

    $display("RESULT flits %0d markers %0d first marker %0d cycles after flit mode, checks %0d",
             flits, markers, first_marker_delay, checks);
    if (markers < 4 || flits < 100) fail("too few flits or markers");
    if (fec_on) begin
      $display(
          "RESULT FEC compares %0d, coded cycles %0d, parity markers %0d, parity block words %0d",
          fec_compares, coded_cycles, parity_markers, parity_blocks);
      $display("RESULT FEC held cycles %0d, FEC switches %0d, parity lane %0d", fec_held,
               fec_switches, parity_lane);
      if (coded_cycles < 400 || parity_markers < 4)
        fail("too few coded cycles or markers with FEC");
      if (idle_rounds > 0 && (parity_blocks == 0 || fec_held == 0))
        fail("no exit block or idle period with FEC");
      if (fec_toggle && fec_switches != 2) fail("FEC did not change twice");
    end
    if (idle_rounds > 0) begin
      $display("RESULT idle requests %0d, IDLE flits %0d, idle periods %0d, held cycles %0d",
               idle_reqs, idle_flits, sleeps, held_cycles);
      $display("RESULT exits %0d, exit block words %0d, exit markers %0d, first flits %0d", exits,
               block_words, exit_markers, exit_flits);
      $display("RESULT exit done %0d, link drops %0d, reframes %0d", exit_dones, drops, reframes);
      if (idle_reqs < idle_rounds) fail("fewer entry requests than rounds");
      if (idle_flits == 0 || sleeps == 0) fail("no IDLE flit or idle period checked");
      if (!(drop_entry || drop_idle || drop_exit)) begin
        if (exit_markers != idle_rounds || exit_flits != idle_rounds || exit_dones != idle_rounds)
          fail("an exit was not followed by its marker, first flit and exit done");
        if (idle_flits != 2 * idle_rounds) fail("not two IDLE flits in every round");
      end else if (drops == 0) begin
        fail("no link drop during idle");
      end
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
