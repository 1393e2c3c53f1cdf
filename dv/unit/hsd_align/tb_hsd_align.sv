// ============================================================================
// tb_hsd_align.sv : lock and deskew testbench with bit-level skew
// ============================================================================

module tb_hsd_align;
  import hsd_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned MAX_SKEW_BITS = 256;
  localparam int unsigned HIST_WORDS = 16;
  localparam int unsigned TX_HIST = 64;
  localparam int unsigned MAX_DELAY = 8;
  localparam int unsigned WRAP_CAP = 80;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic       clk = 1'b0;
  logic       rst_n;
  logic       test_enable;
  phy_words_t rx_word;
  phy_mask_t  rx_valid;
  logic       search;
  phy_mask_t  lane_enable;
  phy_mask_t  lane_locked;
  phy_mask_t  lane_deskewed;
  logic       done;
  phy_words_t out_word;
  phy_mask_t  out_marker;
  phy_words_t mon_word;
  logic       move_active;
  lane_idx_t  move_lane;
  logic       move_down;
  logic       move_to_mon;
  logic       move_to_data;
  logic       move_commit;
  phy_mask_t  room_down;
  phy_mask_t  room_up;
  phy_mask_t  out_valid;
  logic       pm_idle;
  logic       pm_gate;
  logic       pm_wake;
  phy_mask_t  pm_lanes;
  logic       exit_comma;
  logic       exit_framed;
  logic       exit_marker;
  logic       exit_offset_err;

  always #5 clk = !clk;

  hsd_align u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_test_enable    (test_enable),
      .i_rx_word        (rx_word),
      .i_rx_valid       (rx_valid),
      .i_search         (search),
      .i_lane_enable    (lane_enable),
      .o_lane_locked    (lane_locked),
      .o_lane_deskewed  (lane_deskewed),
      .o_done           (done),
      .o_word           (out_word),
      .o_marker         (out_marker),
      .i_mon_word       (mon_word),
      .i_move_active    (move_active),
      .i_move_lane      (move_lane),
      .i_move_down      (move_down),
      .i_move_to_mon    (move_to_mon),
      .i_move_to_data   (move_to_data),
      .i_move_commit    (move_commit),
      .o_move_room_down (room_down),
      .o_move_room_up   (room_up),
      .o_valid          (out_valid),
      .i_pm_idle        (pm_idle),
      .i_pm_gate        (pm_gate),
      .i_pm_wake        (pm_wake),
      .i_pm_lanes       (pm_lanes),
      .o_exit_comma     (exit_comma),
      .o_exit_framed    (exit_framed),
      .o_exit_marker    (exit_marker),
      .o_exit_offset_err(exit_offset_err)
  );

  // ==========================================================================
  // Transmitter and channel model
  // ==========================================================================
  // Every lane sends the same pattern kind in the same cycle. The channel
  // delays each lane's bit stream by its skew in bits, and the receiver cuts
  // it into 32-bit words with bit 0 first.

  typedef enum int {
    TX_BLOCKS,
    TX_TRAFFIC,
    TX_IDLE,
    TX_EXIT
  } tx_mode_e;

  tx_mode_e                            tx_mode;
  int unsigned                         tx_cycle;
  int unsigned                         block_word;
  logic        [   TBLOCK_COUNT_W-1:0] block_count;
  lfsr_t                               lfsr                       [NUM_PHY_LANES];
  word_t                               tx_now                     [NUM_PHY_LANES];
  bit                                  marker_now;
  logic        [HIST_WORDS*WORD_W-1:0] line                       [NUM_PHY_LANES];
  int unsigned                         skew                       [NUM_PHY_LANES];
  phy_mask_t                           dead;
  phy_mask_t                           silent;
  phy_mask_t                           stuck;
  bit                                  send_marker;
  int unsigned                         error_per_mille = 0;
  // Loop bound of channel_step. A variable keeps Verilator from unrolling
  // the lane loop in each of the many places it copies the task into.
  int                                  lane_count = NUM_PHY_LANES;
  bit                                  inject_errors;

  // Each sampler reads the lane's bit stream at the lane's skew plus its own
  // shift in bits, or returns noise while it is away from the eye. A sampler
  // at the copy 64 codes lower sees every bit one place later (shift +1).
  int                                  data_shift                 [NUM_PHY_LANES];
  int                                  mon_shift                  [NUM_PHY_LANES];
  phy_mask_t                           data_noise;
  phy_mask_t                           mon_noise;

  // Sent words and marker flags by cycle, for the checker
  word_t                               tx_hist                    [NUM_PHY_LANES] [TX_HIST];
  bit                                  marker_hist                [      TX_HIST];

  // Low-power idle: words of an idle transmitter are not driven, and the
  // receiver delivers a valid word only when every bit of it was driven and
  // its samplers are on. Words sent with an injected bit error are kept as
  // sent, and flagged.
  int unsigned                         exit_blocks;
  int unsigned                         exit_pos;
  bit                                  rx_on;
  int unsigned                         valid_drop_per_cent = 0;
  bit                                  drv_hist                   [      TX_HIST];
  bit                                  rxv_hist                   [NUM_PHY_LANES] [TX_HIST];
  word_t                               sent_hist                  [NUM_PHY_LANES] [TX_HIST];
  bit                                  err_hist                   [NUM_PHY_LANES] [TX_HIST];
  bit                                  shift_hist                 [NUM_PHY_LANES] [TX_HIST];
  int                                  corrupt_lane;
  int unsigned                         corrupt_cycle;
  int unsigned                         corrupt_bit;
  int                                  shift_lane;
  int unsigned                         shift_from;
  int unsigned                         shift_to;
  int                                  shift_bits;

  function automatic word_t next_tx_word(input int p);
    word_t w;
    if (tx_mode == TX_EXIT) begin
      // Exit blocks count down the blocks left, then the marker
      if (exit_pos < exit_blocks * TBLOCK_WORDS) begin
        case (exit_pos % TBLOCK_WORDS)
          0: w = COMMA_WORD;
          1:
          w = {
            TBLOCK_TAG, lane_idx_t'(p), TBLOCK_COUNT_W'(exit_blocks - 1 - exit_pos / TBLOCK_WORDS)
          };
          default: begin
            w       = lfsr_word(lfsr[p]);
            lfsr[p] = lfsr_next(lfsr[p]);
          end
        endcase
      end else begin
        w = MARKER_WORD;
      end
    end else if (tx_mode == TX_IDLE) begin
      w = $urandom();
    end else if (tx_mode == TX_BLOCKS) begin
      // A stuck lane sends count 0 in every block, so no two blocks agree
      case (block_word)
        0: w = COMMA_WORD;
        1: w = {TBLOCK_TAG, lane_idx_t'(p), stuck[p] ? TBLOCK_COUNT_W'(0) : block_count};
        default: begin
          w       = lfsr_word(lfsr[p]);
          lfsr[p] = lfsr_next(lfsr[p]);
        end
      endcase
    end else begin
      w = $urandom();
      if (marker_now) w = MARKER_WORD;
    end
    return w;
  endfunction

  // Advances the transmitter by one cycle and drives the received words
  task automatic channel_step();
    int unsigned now;
    now = tx_cycle % TX_HIST;
    marker_now  = ((tx_mode == TX_TRAFFIC) && send_marker) ||
        ((tx_mode == TX_EXIT) && exit_pos == exit_blocks * TBLOCK_WORDS);
    send_marker = 1'b0;
    drv_hist[now] = (tx_mode != TX_IDLE);
    for (int p = 0; p < lane_count; p++) begin
      word_t sent;
      int    lane_skew;
      int    head;
      tx_now[p]        = next_tx_word(p);
      tx_hist[p][now]  = tx_now[p];
      sent             = tx_now[p];
      err_hist[p][now] = 1'b0;
      if (p == corrupt_lane && tx_cycle == corrupt_cycle) begin
        sent[corrupt_bit] = !sent[corrupt_bit];
        err_hist[p][now]  = 1'b1;
      end
      sent_hist[p][now] = sent;
      line[p]           = {sent, line[p][HIST_WORDS*WORD_W-1:WORD_W]};
      lane_skew         = skew[p];
      if (p == shift_lane && tx_cycle >= shift_from && tx_cycle <= shift_to)
        lane_skew += shift_bits;
      if (silent[p]) rx_word[p] = '0;
      else if (dead[p] || data_noise[p]) rx_word[p] = $urandom();
      else rx_word[p] = line[p][(HIST_WORDS-1)*WORD_W-lane_skew-data_shift[p]+:WORD_W];
      if (mon_noise[p] || dead[p] || silent[p]) mon_word[p] = $urandom();
      else mon_word[p] = line[p][(HIST_WORDS-1)*WORD_W-skew[p]-mon_shift[p]+:WORD_W];
      // Bit errors while training only, as traffic is checked word by word
      // The bit index is drawn first, because Verilator evaluates the index
      // of a compound assignment twice and then often flips nothing.
      if (inject_errors && $urandom_range(999) < error_per_mille) begin
        int unsigned bit_index;
        bit_index = $urandom_range(WORD_W - 1);
        rx_word[p][bit_index] = !rx_word[p][bit_index];
      end
      // Every bit of the received word driven, the samplers on, and now and
      // then a word dropped on purpose
      head = int'(tx_cycle) - (lane_skew + data_shift[p]) / int'(WORD_W) + int'(TX_HIST);
      rx_valid[p] = !silent[p] && rx_on && drv_hist[head%TX_HIST] &&
          ((lane_skew + data_shift[p]) % int'(WORD_W) == 0 || drv_hist[(head-1)%TX_HIST]);
      if (tx_mode == TX_TRAFFIC && $urandom_range(99) < valid_drop_per_cent) rx_valid[p] = 1'b0;
      if (!rx_valid[p] && !silent[p]) rx_word[p] = $urandom();
      rxv_hist[p][now] = rx_valid[p];
      shift_hist[p][now] = (p == shift_lane && tx_cycle + MAX_DELAY + 2 >= shift_from &&
                            tx_cycle <= shift_to);
    end
    marker_hist[now] = marker_now;
    if (tx_mode == TX_BLOCKS) begin
      block_word = (block_word + 1) % TBLOCK_WORDS;
      if (block_word == 0) block_count++;
    end
    if (tx_mode == TX_EXIT) begin
      exit_pos++;
      if (exit_pos > exit_blocks * TBLOCK_WORDS) tx_mode = TX_TRAFFIC;
    end
    tx_cycle++;
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================
  // Once alignment has ended, every kept lane must show, in the same cycle,
  // the word sent in cycle (now - latency), where the latency is set by the
  // latest kept lane.

  int unsigned errors;
  int unsigned checks;
  int unsigned word_checks;
  int unsigned marker_checks;
  bit          check_words;
  int unsigned latency;
  phy_mask_t   live;
  phy_mask_t   kept;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", tx_cycle, msg);
  endtask

  function automatic int unsigned expected_latency();
    int unsigned worst;
    worst = 0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (kept[p] && skew[p] / WORD_W > worst) worst = skew[p] / WORD_W;
    end
    return worst + LATENCY;
  endfunction

  // The word on o_word is the one sampled at the last enabled edge of the
  // lane clock, less the latency. Every output follows the reference model
  // of the exit check further below.
  int unsigned valid_checks;
  int unsigned lane_idx;
  bit          held;
  bit          idle_before;

  // Received valid of sent word s: the received word that holds its first
  // bit, and the next one unless the lane's bit offset is 0
  function automatic bit valid_model(input int p, input int unsigned s);
    int unsigned a;
    a = skew[p] / WORD_W;
    return rxv_hist[p][(s+a)%TX_HIST] && (skew[p] % WORD_W == 0 || rxv_hist[p][(s+a+1)%TX_HIST]);
  endfunction

  // Words never match where either received word of the window was invalid
  function automatic bit marker_model(input int p, input int unsigned s);
    int unsigned a;
    a = skew[p] / WORD_W;
    return marker_hist[s%TX_HIST] && rxv_hist[p][(s+a)%TX_HIST] &&
        rxv_hist[p][(s+a+1)%TX_HIST] && !err_hist[p][s%TX_HIST];
  endfunction

  // --------------------------------------------------------------------------
  // Exit check reference
  // --------------------------------------------------------------------------
  // After a wake, a block is good when every map lane shows the comma on
  // o_word, valid, in one cycle, and valid words with the same count in the
  // next. The marker is due 16 x (count + 1) words after word 0 of the first
  // good block. Commas are seen, at any offset, in the window of the last
  // two words that a lane took, both valid.

  typedef enum int {
    XM_OFF,
    XM_WAKE,
    XM_FRAME
  } xm_state_e;

  xm_state_e                xm_state;
  xm_state_e                xm_state_now;
  bit                       xm_comma_prev;
  bit                       xm_framed_next;
  bit                       xm_marker_now;
  int unsigned              xm_marker_sent;
  int unsigned              framed_seen;
  int unsigned              markers_seen;
  int unsigned              count_seen         [ TBLOCK_WORDS];
  word_t                    hm_cur             [NUM_PHY_LANES];
  word_t                    hm_prev            [NUM_PHY_LANES];
  bit                       hm_cur_valid       [NUM_PHY_LANES];
  bit                       hm_prev_valid      [NUM_PHY_LANES];
  logic        [WORD_W-1:0] hm_hit             [NUM_PHY_LANES];
  bit                       hm_comma_next;
  bit                       hm_offset_err_next;
  int                       stray_last         [NUM_PHY_LANES];
  int                       hm_cycle;
  int unsigned              locked_offset      [NUM_PHY_LANES];
  int unsigned              comma_cycles;
  int unsigned              offset_err_seen;

  function automatic bit word_known(input int p, input int unsigned s);
    return !held && valid_model(p, s) && !shift_hist[p][s%TX_HIST];
  endfunction

  task automatic exit_model_outputs(input int unsigned sent);
    xm_marker_now = (xm_state == XM_FRAME) && (sent == xm_marker_sent);
    checks += 2;
    if (exit_framed !== xm_framed_next) begin
      fail($sformatf("exit framed %b expected %b", exit_framed, xm_framed_next));
    end
    if (exit_marker !== xm_marker_now) begin
      fail($sformatf("exit marker %b expected %b", exit_marker, xm_marker_now));
    end
    if (xm_framed_next) framed_seen++;
    if (xm_marker_now) begin
      markers_seen++;
      checks++;
      if (!marker_hist[sent%TX_HIST]) fail("exit marker placed where no marker was sent");
    end
  endtask

  task automatic exit_model_update(input int unsigned sent);
    bit                        all_comma;
    bit                        good;
    logic [TBLOCK_COUNT_W-1:0] count_and;
    logic [TBLOCK_COUNT_W-1:0] count_or;
    xm_framed_next = 1'b0;
    if (xm_marker_now) xm_state = XM_OFF;
    all_comma = (pm_lanes != '0);
    good      = (pm_lanes != '0);
    count_and = '1;
    count_or  = '0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (pm_lanes[p]) begin
        all_comma = all_comma && word_known(p, sent) && sent_hist[p][sent%TX_HIST] == COMMA_WORD;
        good = good && word_known(p, sent);
        count_and &= sent_hist[p][sent%TX_HIST][TBLOCK_COUNT_W-1:0];
        count_or |= sent_hist[p][sent%TX_HIST][TBLOCK_COUNT_W-1:0];
      end
    end
    if (good && xm_comma_prev && count_and == count_or && xm_state == XM_WAKE) begin
      xm_state       = XM_FRAME;
      xm_framed_next = 1'b1;
      xm_marker_sent = sent - 1 + TBLOCK_WORDS * (int'(count_or) + 1);
      if (count_or < TBLOCK_WORDS) count_seen[count_or]++;
    end
    xm_comma_prev = all_comma;
    if (pm_wake) xm_state = XM_WAKE;
    if (!pm_idle) xm_state = XM_OFF;
  endtask

  function automatic logic [WORD_W-1:0] comma_offsets(input word_t cur, input word_t prev);
    logic [2*WORD_W-1:0] window;
    logic [  WORD_W-1:0] hits;
    window = {cur, prev};
    for (int k = 0; k < WORD_W; k++) hits[k] = (window[k+:WORD_W] == COMMA_WORD);
    return hits;
  endfunction

  task automatic hit_model_update();
    bit comma_any;
    bit offset_err;
    hm_cycle++;
    if (!rst_n) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        hm_hit[p]        = '0;
        hm_cur_valid[p]  = 1'b0;
        hm_prev_valid[p] = 1'b0;
        stray_last[p]    = -1;
      end
      hm_comma_next      = 1'b0;
      hm_offset_err_next = 1'b0;
      return;
    end

    // Outputs of this cycle
    checks += 2;
    if (exit_comma !== hm_comma_next) begin
      fail($sformatf("exit comma %b expected %b", exit_comma, hm_comma_next));
    end
    if (exit_offset_err !== hm_offset_err_next) begin
      fail($sformatf("exit offset error %b expected %b", exit_offset_err, hm_offset_err_next));
    end
    if (exit_comma) comma_cycles++;
    if (exit_offset_err) offset_err_seen++;

    // Commas of this cycle, registered for the next one. A comma away from
    // the locked offset exactly 16 cycles after the last one on its lane is
    // an offset error.
    comma_any  = 1'b0;
    offset_err = 1'b0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      bit in_map;
      bit stray;
      in_map = pm_lanes[p] && !held;
      if (in_map && hm_hit[p] != '0) comma_any = 1'b1;
      stray = in_map && lane_locked[p] && ((hm_hit[p] & ~(WORD_W'(1) << locked_offset[p])) != '0);
      if (xm_state_now == XM_OFF) begin
        stray_last[p] = -1;
      end else if (stray) begin
        if (stray_last[p] >= 0 && hm_cycle - stray_last[p] == TBLOCK_WORDS) offset_err = 1'b1;
        stray_last[p] = hm_cycle;
      end
    end
    hm_comma_next      = pm_idle && !held && comma_any;
    hm_offset_err_next = offset_err;

    // Lane stages take the words of this cycle unless the lane clock is gated
    if (!pm_gate || test_enable) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        hm_hit[p] = (hm_cur_valid[p] && hm_prev_valid[p]) ? comma_offsets(hm_cur[p], hm_prev[p]) :
            '0;
        hm_prev[p] = hm_cur[p];
        hm_prev_valid[p] = hm_cur_valid[p];
        hm_cur[p] = rx_word[p];
        hm_cur_valid[p] = rx_valid[p] && lane_enable[p];
      end
    end
  endtask

  always @(posedge clk) begin
    xm_state_now = xm_state;
    if (rst_n && check_words) begin
      int unsigned sent;
      sent = lane_idx + 1 - latency;
      exit_model_outputs(sent);
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (kept[p] && !shift_hist[p][sent%TX_HIST]) begin
          bit exp_valid;
          bit exp_marker;
          exp_valid = !held && valid_model(p, sent);
          valid_checks++;
          if (out_valid[p] !== exp_valid) begin
            fail($sformatf(
                 "lane %0d valid %b expected %b (held %b)", p, out_valid[p], exp_valid, held));
          end
          if (exp_valid && !err_hist[p][sent%TX_HIST]) begin
            word_checks++;
            if (out_word[p] !== tx_hist[p][sent%TX_HIST]) begin
              fail($sformatf(
                   "lane %0d word %h expected %h (latency %0d)",
                   p,
                   out_word[p],
                   tx_hist[p][sent%TX_HIST],
                   latency
                   ));
            end
          end
          exp_marker = (!held && !idle_before && marker_model(p, sent)) ||
              (pm_lanes[p] && xm_marker_now);
          marker_checks++;
          if (out_marker[p] !== exp_marker) begin
            fail($sformatf("lane %0d marker %0b expected %0b", p, out_marker[p], exp_marker));
          end
        end else if (out_marker[p] === 1'b1 && !lane_locked[p]) begin
          fail($sformatf("marker on lane %0d, which is not locked", p));
        end
      end
      exit_model_update(sent);
    end
    hit_model_update();

    // Lane stages take the word of this cycle unless the lane clock is gated.
    // The marker mask follows i_pm_idle one cycle later.
    held        = pm_gate && rst_n;
    idle_before = pm_idle && rst_n;
    if (!held || test_enable) lane_idx = tx_cycle - 1;
  end

  // --------------------------------------------------------------------------
  // Lane clock
  // --------------------------------------------------------------------------
  // Behind a closed gate every lane output holds. With the test enable high
  // the gate passes the clock, so in idle, where every received word is
  // noise, o_word of each live lane changes at every edge.
  phy_words_t  word_before;
  bit          edge_gated;
  bit          edge_tested;
  int unsigned hold_checks;
  int unsigned run_checks;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (edge_gated) begin
          hold_checks++;
          if (out_word[p] !== word_before[p]) begin
            fail($sformatf("lane %0d word changed behind the closed gate", p));
          end
        end else if (edge_tested && live[p]) begin
          run_checks++;
          if (out_word[p] === word_before[p]) begin
            fail($sformatf("lane %0d word held with the test enable high", p));
          end
        end
      end
    end
    word_before = out_word;
    edge_gated  = rst_n && pm_gate && !test_enable;
    edge_tested = rst_n && pm_gate && test_enable;
  end

  // A search drops every delay at once. With +search_in_traffic the skews
  // stay across a retrain, and the two words after the search, still in the
  // old framing, must come out of each lane without its delay.
  bit          search_in_traffic;
  bit          search_armed;
  int unsigned search_cycle;

  always @(posedge clk) begin
    if (rst_n && search_armed && tx_cycle >= search_cycle + 2 && tx_cycle <= search_cycle + 3) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (kept[p]) begin
          int unsigned sent;
          sent = (tx_cycle - 1 - LATENCY - skew[p] / WORD_W) % TX_HIST;
          checks++;
          if (out_word[p] !== tx_hist[p][sent]) begin
            fail($sformatf(
                 "lane %0d word %h after a search, expected %h without delay",
                 p,
                 out_word[p],
                 tx_hist[p][sent]
                 ));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Scenario
  // ==========================================================================

  string       skew_mode = "random";
  string       move_test = "";
  int unsigned move_count = 100;
  int unsigned marker_per_cent = 1;
  int unsigned move_offsets            [4] = '{0, 1, WORD_W - 2, WORD_W - 1};
  int unsigned offset_base = 0;
  int unsigned dead_lanes = 0;
  int unsigned silent_lanes = 0;
  int unsigned disabled_lanes = 0;
  int unsigned retrains = 1;
  int unsigned resets = 1;
  int unsigned traffic_cycles = 2000;
  int unsigned done_bound = 200;
  int unsigned left_out_bound = 400;
  int unsigned outlier_bits = 308;
  int unsigned outlier_spread = 0;
  int unsigned stuck_lanes = 0;
  int unsigned enable_drops = 0;
  bit          edge_drive = 1'b0;
  string       idle_test = "";
  int unsigned idle_exits = 8;
  int unsigned min_counts = 0;
  int unsigned exits_made;
  int unsigned pauses_made;
  bit          test_enable_idle = 1'b0;
  int unsigned tests_made;

  task automatic choose_skews();
    int unsigned base;
    int unsigned late;
    base = $urandom_range(31);
    late = $urandom_range(NUM_PHY_LANES - 1);
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      case (skew_mode)
        "offsets": begin
          // Bit offsets offset_base .. offset_base + 17, word skew 0 to 7
          skew[p] = (offset_base + p) % WORD_W + WORD_W * $urandom_range(7);
        end
        "eight": begin
          // One lane exactly 8 words behind all others
          skew[p] = base + ((p == late) ? MAX_SKEW_BITS : 0);
        end
        "moves": begin
          // Offsets 0, 1, 30 and 31 at delays 1 to 7, plus lane 16 at offset
          // 31 with no delay and lane 17 at offset 0 with the full delay
          if (p == NUM_PHY_LANES - 2) skew[p] = MAX_SKEW_BITS + WORD_W - 1;
          else if (p == NUM_PHY_LANES - 1) skew[p] = 0;
          else skew[p] = move_offsets[p%4] + WORD_W * $urandom_range(7, 1);
        end
        "words": begin
          // Whole words of skew only, every lane at bit offset 0
          skew[p] = WORD_W * $urandom_range(MAX_DELAY);
        end
        "eight_early": begin
          // One lane exactly 8 words ahead of all others
          skew[p] = base + ((p == late) ? 0 : MAX_SKEW_BITS);
        end
        "late": begin
          // Lanes within 20 UI, and one lane outlier_bits or more behind
          skew[p] = base +
              ((p == late) ? outlier_bits + $urandom_range(outlier_spread) : $urandom_range(20));
        end
        "early": begin
          // One lane outlier_bits or more ahead of the others, which are within 20 UI
          skew[p] = base + ((p == late) ? 0 : outlier_bits + $urandom_range(20));
        end
        default: begin
          skew[p] = base + $urandom_range(MAX_SKEW_BITS);
        end
      endcase
    end
    $display("skews (bits): %p", skew);
  endtask

  function automatic phy_mask_t pick_lanes(input int unsigned count, input phy_mask_t avoid);
    phy_mask_t m;
    int        lane;
    m = '0;
    for (int k = 0; k < count; k++) begin
      do lane = $urandom_range(NUM_PHY_LANES - 1); while (m[lane] || avoid[lane]);
      m[lane] = 1'b1;
    end
    return m;
  endfunction

  task automatic run_cycles(input int unsigned n);
    repeat (n) begin
      @(negedge clk);
      channel_step();
    end
  endtask

  // Controls change either between clock edges or, like the outputs of the
  // training state machine, just after a rising edge
  task automatic pulse_search();
    if (edge_drive) begin
      @(posedge clk);
      search <= 1'b1;
      run_cycles(1);
      @(posedge clk);
      search <= 1'b0;
      run_cycles(1);
    end else begin
      @(negedge clk);
      search = 1'b1;
      channel_step();
      search_cycle = tx_cycle;
      @(negedge clk);
      search = 1'b0;
      channel_step();
    end
  endtask

  task automatic drop_enable(input int lane);
    if (edge_drive) begin
      @(posedge clk);
      lane_enable[lane] <= 1'b0;
      run_cycles(1);
      @(posedge clk);
      lane_enable[lane] <= 1'b1;
      run_cycles(1);
    end else begin
      @(negedge clk);
      lane_enable[lane] = 1'b0;
      channel_step();
      @(negedge clk);
      lane_enable[lane] = 1'b1;
      channel_step();
    end
  endtask

  // Kept lanes by the rule of the specification. Each measured lane is
  // tried as the latest, from lane 0, and the first largest set of measured
  // lanes that arrive 0 to MAX_DELAY words before it is kept. A lane's
  // arrival in words is its skew in whole words.
  function automatic phy_mask_t kept_model();
    phy_mask_t measured;
    phy_mask_t best;
    int        best_count;
    measured   = live & ~stuck;
    best       = '0;
    best_count = 0;
    for (int j = 0; j < NUM_PHY_LANES; j++) begin
      phy_mask_t window;
      window = '0;
      if (!measured[j]) continue;
      for (int i = 0; i < NUM_PHY_LANES; i++) begin
        int lag;
        lag = int'(skew[j] / WORD_W) - int'(skew[i] / WORD_W);
        if (measured[i] && lag >= 0 && lag <= int'(MAX_DELAY)) window[i] = 1'b1;
      end
      if ($countones(window) > best_count) begin
        best       = window;
        best_count = $countones(window);
      end
    end
    return best;
  endfunction

  // Alignment ends within done_bound when every enabled lane is measured,
  // and within the bound from the first arrival when one is never measured
  task automatic wait_deskewed();
    int unsigned waited;
    int unsigned bound;
    bound = ((lane_enable & ~(live & ~stuck)) == '0) ? done_bound :
        (done_bound > left_out_bound) ? done_bound : left_out_bound;
    waited = 0;
    while (waited < bound && !(done === 1'b1 && (lane_deskewed & kept) == kept)) begin
      run_cycles(1);
      waited++;
    end
    $display("alignment ended %0d cycles after the search", waited);
    checks++;
    if (done !== 1'b1 || lane_deskewed !== kept) begin
      fail($sformatf(
           "done %b and deskewed %h after %0d cycles, expected kept lanes %h (locked %h)",
           done,
           lane_deskewed,
           bound,
           kept,
           lane_locked
           ));
    end
  endtask

  // Training blocks until alignment ends, then traffic with markers,
  // checked word by word on the kept lanes
  task automatic train_and_check(input bit search_first);
    kept = kept_model();
    $display("kept lanes %h", kept);
    check_words   = 1'b0;
    tx_mode       = TX_BLOCKS;
    inject_errors = 1'b1;
    if (search_first) pulse_search();
    wait_deskewed();

    // A locked lane whose enable falls for one cycle unlocks and trains again
    for (int d = 0; d < enable_drops; d++) begin
      int lane;
      do lane = $urandom_range(NUM_PHY_LANES - 1); while (!live[lane]);
      drop_enable(lane);
      checks++;
      if (lane_locked[lane] !== 1'b0)
        fail($sformatf("lane %0d kept its lock without enable", lane));
      wait_deskewed();
    end
    inject_errors = 1'b0;
    run_cycles(TBLOCK_WORDS * 2);
    checks++;
    if (done !== 1'b1) fail("done fell after the end of alignment");
    checks++;
    if ((lane_locked & ~live) != '0) begin
      fail($sformatf("lanes %h locked without a pattern", lane_locked & ~live));
    end
    checks++;
    if (lane_deskewed != kept) begin
      fail($sformatf("lanes %h deskewed, expected %h", lane_deskewed, kept));
    end

    // Traffic, with a marker now and then
    latency     = expected_latency();
    check_words = 1'b1;
    tx_mode     = TX_TRAFFIC;
    for (int c = 0; c < traffic_cycles; c++) begin
      if ($urandom_range(99) == 0) send_marker = 1'b1;
      run_cycles(1);
    end
    if (move_test != "") run_moves();
    check_words = 1'b0;
  endtask


  // ==========================================================================
  // Eye-copy moves
  // ==========================================================================
  // The testbench plays the move controller. Each sampler gives the lane's
  // stream only in the cycles where the aligner may use it, and noise in every
  // other cycle, so a word taken from the wrong window or in the wrong cycle
  // shows up in the word checker.

  typedef enum int {
    MV_COMMIT,
    MV_IDLE,
    MV_EARLY,
    MV_ABORT,
    MV_ABORT_JUMP,
    MV_ABANDON,
    MV_SEARCH
  } move_kind_e;

  int unsigned moves_made;
  int unsigned moves_committed;
  int unsigned wraps_down;
  int unsigned wraps_up;
  int unsigned refusals;
  int unsigned room_checks;

  function automatic int lane_offset_model(input int lane);
    return skew[lane] % WORD_W;
  endfunction

  function automatic int lane_delay_model(input int lane);
    return int'(latency - LATENCY) - int'(skew[lane] / WORD_W);
  endfunction

  function automatic bit room_model(input int lane, input bit down);
    if (!kept[lane]) return 1'b0;
    if (down) return lane_offset_model(lane) != WORD_W - 1 || lane_delay_model(lane) >= 1;
    return lane_offset_model(lane) != 0 || lane_delay_model(lane) < MAX_DELAY;
  endfunction

  task automatic check_room();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      room_checks++;
      if (room_down[p] !== room_model(p, 1'b1) || room_up[p] !== room_model(p, 1'b0)) begin
        fail($sformatf(
             "lane %0d room down %b up %b, expected %b %b (offset %0d delay %0d)",
             p,
             room_down[p],
             room_up[p],
             room_model(
                 p, 1'b1
             ),
             room_model(
                 p, 1'b0
             ),
             lane_offset_model(
                 p
             ),
             lane_delay_model(
                 p
             )
             ));
      end
    end
  endtask

  task automatic traffic_step();
    if ($urandom_range(99) < marker_per_cent) send_marker = 1'b1;
    channel_step();
  endtask

  // Quiet cycles between moves, with the lane and direction wandering
  task automatic idle_between_moves();
    repeat ($urandom_range(
        30, 6
    )) begin
      @(negedge clk);
      move_lane   = lane_idx_t'($urandom_range(31));
      move_down   = 1'(($urandom_range(1)));
      move_commit = 1'(($urandom_range(1)));
      traffic_step();
    end
  endtask

  // One move of one lane. Cycle c0 carries i_move_to_mon and c1 the return
  // (or, for an abandoned move, the first cycle with i_move_active low).
  task automatic do_move(input int lane, input bit down, input move_kind_e kind);
    int shift;
    int c0;
    int c1;
    int last;
    int search_at;
    bit to_monitor;
    bit wrap;
    bit moved;
    shift = down ? 1 : -1;
    c0 = $urandom_range(6, 2);
    c1 = c0 + $urandom_range(24, 1);
    last = c1 + 1 + $urandom_range(3);
    search_at = $urandom_range(c1, c0 - 1);
    to_monitor = !(kind inside {MV_IDLE, MV_EARLY});
    wrap = (kind == MV_COMMIT) &&
        (down ? lane_offset_model(lane) == WORD_W - 1 : lane_offset_model(lane) == 0);
    moved = 1'b0;
    move_lane = lane_idx_t'(lane);
    move_down = down;
    mon_shift[lane] = shift;

    for (int t = 0; t <= c1 + 12; t++) begin
      @(negedge clk);

      // The lane shows room again, from its new offset and delay, in the
      // twelfth cycle after the return
      if (t == c1 + 12 && kind != MV_SEARCH) begin
        if (kind == MV_COMMIT) begin
          skew[lane] += shift;
          moved = 1'b1;
        end
        check_room();
      end

      // No room while the lane is in a move
      if (to_monitor && (t == c0 + 2 || t == c1 + 11) && kind != MV_SEARCH) begin
        room_checks++;
        if (room_down[lane] !== 1'b0 || room_up[lane] !== 1'b0) begin
          fail($sformatf("lane %0d shows room during its move", lane));
        end
      end

      // Controls
      move_active  = (t < last) && !(kind == MV_ABANDON && t >= c1);
      move_to_mon  = to_monitor && (t == c0);
      move_to_data = !(kind inside {MV_IDLE, MV_ABANDON, MV_SEARCH}) && (t == c1);
      move_commit  = (t == c1) ? (kind == MV_COMMIT) : 1'(($urandom_range(1)));
      search       = (kind == MV_SEARCH) && (t == search_at);
      if (search) check_words = 1'b0;

      // Monitor at the copy from c0 - 2 up to the return
      mon_noise[lane]  = !(to_monitor && t >= c0 - 2 && t <= ((kind == MV_ABANDON) ? c1 - 1 : c1));

      // Data words unused from c0, and from the copy of the return from c1 - 1
      data_noise[lane] = to_monitor && t >= c0 && t <= c1 - 2;
      data_shift[lane] = (kind == MV_COMMIT && t >= c1 - 1 && !moved) ? shift : 0;
      if (kind == MV_ABORT_JUMP && t > c0 && t < c1 - 2) begin
        data_noise[lane] = 1'b0;
        data_shift[lane] = shift;
      end
      traffic_step();
    end

    search          = 1'b0;
    mon_noise[lane] = 1'b1;
    if (moved) begin
      moves_committed++;
      if (wrap && down) wraps_down++;
      if (wrap && !down) wraps_up++;
    end
    moves_made++;
  endtask

  // A move is made only where the lane has room, as the controller would.
  // The room outputs are checked against the model first.
  task automatic try_move(input int lane, input bit down, input move_kind_e kind);
    idle_between_moves();
    check_room();
    if (!room_model(lane, down)) refusals++;
    else do_move(lane, down, kind);
  endtask

  function automatic move_kind_e random_kind();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 60) return MV_COMMIT;
    if (pick < 68) return MV_IDLE;
    if (pick < 76) return MV_EARLY;
    if (pick < 84) return MV_ABORT;
    if (pick < 92) return MV_ABORT_JUMP;
    return MV_ABANDON;
  endfunction

  task automatic run_moves();
    case (move_test)
      "offsets": begin
        // Down and up from offsets 0, 1, 30 and 31, each lane back where it began
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          try_move(p, 1'b1, MV_COMMIT);
          try_move(p, 1'b0, MV_COMMIT);
          try_move(p, 1'b0, MV_COMMIT);
          try_move(p, 1'b1, MV_COMMIT);
        end
      end
      "wraps": begin
        // The lane at offset 0 with the full delay goes down through a wrap
        // and back up to the upper limit. The lane at offset 31 with no delay
        // goes up through a wrap and back down to the lower limit.
        for (int n = 0; n < WORD_W + 1; n++) try_move(NUM_PHY_LANES - 1, 1'b1, MV_COMMIT);
        for (int n = 0; n < WRAP_CAP && room_model(NUM_PHY_LANES - 1, 1'b0); n++) begin
          try_move(NUM_PHY_LANES - 1, 1'b0, MV_COMMIT);
        end
        try_move(NUM_PHY_LANES - 1, 1'b0, MV_COMMIT);
        for (int n = 0; n < WORD_W + 1; n++) try_move(NUM_PHY_LANES - 2, 1'b0, MV_COMMIT);
        for (int n = 0; n < WRAP_CAP && room_model(NUM_PHY_LANES - 2, 1'b1); n++) begin
          try_move(NUM_PHY_LANES - 2, 1'b1, MV_COMMIT);
        end
        try_move(NUM_PHY_LANES - 2, 1'b1, MV_COMMIT);
      end
      "aborts": begin
        // Every way of ending a move without a commit, at each offset and
        // direction, each followed by a committed move of the same lane
        for (int kind = MV_IDLE; kind <= MV_ABANDON; kind++) begin
          for (int p = 0; p < 4; p++) begin
            for (int down = 0; down < 2; down++) begin
              try_move(p, 1'(down), move_kind_e'(kind));
              try_move(p, 1'(down), MV_COMMIT);
            end
          end
        end
      end
      "search": begin
        repeat ($urandom_range(
            4, 1
        ))
        try_move($urandom_range(NUM_PHY_LANES - 1), 1'(($urandom_range(1))), MV_COMMIT);
        idle_between_moves();
        do_move($urandom_range(NUM_PHY_LANES - 1), 1'(($urandom_range(1))), MV_SEARCH);
      end
      default: begin
        repeat (move_count) begin
          try_move($urandom_range(NUM_PHY_LANES - 1), 1'(($urandom_range(1))), random_kind());
        end
      end
    endcase
    idle_between_moves();
    if (move_test != "search") check_room();
  endtask

  // ==========================================================================
  // Low-power idle
  // ==========================================================================
  // The testbench plays the partner's transmitter and the power unit. An
  // exit sends exit blocks and the marker, and the receiver's samplers come
  // back so that the first fully valid block carries a chosen count.

  function automatic int pick_map_lane();
    int lane;
    do lane = $urandom_range(NUM_PHY_LANES - 1); while (!pm_lanes[lane]);
    return lane;
  endfunction

  // Map lanes: the kept lanes, less up to two of them while at least 8 remain
  task automatic choose_map();
    pm_lanes = kept;
    repeat ($urandom_range(
        2
    )) begin
      int lane;
      if ($countones(pm_lanes) > NUM_HALF_LANES) begin
        lane = pick_map_lane();
        pm_lanes[lane] = 1'b0;
      end
    end
    for (int p = 0; p < NUM_PHY_LANES; p++) locked_offset[p] = lane_offset_model(p);
    $display("map lanes %h", pm_lanes);
  endtask

  // One idle period and its exit, or with pause set a stop of the lane clock
  // in traffic. err_word 0 to 15 puts a bit error in that word of the first
  // valid block on one map lane, 16 in the marker. With offset_blocks 1 or 2
  // one map lane shows the comma at another offset in that many blocks in a
  // row. The channel steps in one place only, because Verilator copies a
  // task into every place that calls it.
  typedef struct {
    int unsigned n_blocks;
    int unsigned first_count;
    int          err_word;
    int unsigned offset_blocks;
    bit          gate;
    bit          pause;
  } idle_case_t;

  task automatic do_idle(input idle_case_t c);
    int unsigned t0;
    int unsigned t_idle;
    int unsigned t_quiet;
    int unsigned t_exit;
    int unsigned rx_back;
    int unsigned wake_at;
    int unsigned t_end;
    int unsigned first_block;
    int unsigned k;
    int unsigned k_gate;
    int unsigned k_step;
    int unsigned k_end;
    int unsigned t_test;
    int unsigned test_cycles;
    int unsigned framed_before;
    int unsigned markers_before;
    int unsigned offset_before;
    bit          drop_idle;
    bit          frames;
    framed_before  = framed_seen;
    markers_before = markers_seen;
    offset_before  = offset_err_seen;
    first_block    = c.n_blocks - 1 - c.first_count;

    // Exit: the receiver takes the IDLE flit, then the lanes go quiet. The
    // receiver wakes so that the first block fully received is first_block.
    t0             = tx_cycle;
    t_idle         = t0 + $urandom_range(40, 10);
    t_quiet        = t_idle + 3;
    t_exit         = t_quiet + 53 + $urandom_range(200, 20) + 30;
    rx_back        = t_exit + TBLOCK_WORDS * first_block - 4;
    wake_at        = rx_back - PHY_RX_WAKE;
    t_end          = t_exit + TBLOCK_WORDS * c.n_blocks + latency + 40;

    // Test enable, with the gate closed and no valid word received
    t_test         = t_quiet + 56;
    test_cycles    = $urandom_range(12, 4);

    // Pause, in loop cycles: the clock stops after k_gate cycles and the
    // channel waits until k_step
    k_gate         = $urandom_range(5, 2);
    k_step         = k_gate + $urandom_range(30, 1);
    k_end          = k_step + $urandom_range(40, 10);

    if (!c.pause && c.err_word >= 0) begin
      corrupt_lane = pick_map_lane();
      corrupt_cycle = (c.err_word == TBLOCK_WORDS) ? t_exit + TBLOCK_WORDS * c.n_blocks :
          t_exit + TBLOCK_WORDS * first_block + c.err_word;
      corrupt_bit = (c.err_word == 1 && $urandom_range(1)) ? $urandom_range(TBLOCK_COUNT_W - 1) :
          $urandom_range(WORD_W - 1);
    end
    if (!c.pause && c.offset_blocks > 0) begin
      int unsigned head;
      shift_lane = pick_map_lane();
      shift_bits = $urandom_range(WORD_W - 1, 1);
      head       = t_exit + TBLOCK_WORDS * first_block + (skew[shift_lane] + shift_bits) / WORD_W;
      shift_from = head - 1;
      shift_to   = head + 2 + TBLOCK_WORDS * (c.offset_blocks - 1);
    end

    drop_idle = 1'b0;
    k         = 0;
    while (c.pause ? k < k_end : tx_cycle < t_end) begin
      bit stall;
      @(negedge clk);
      stall = 1'b0;
      if (c.pause) begin
        pm_idle = (k >= 1) && (k < k_step + 2);
        pm_gate = (k >= k_gate) && (k < k_step);
        stall   = pm_gate;
      end else begin
        if (tx_cycle == t_idle) pm_idle = 1'b1;
        if (tx_cycle == t_quiet) tx_mode = TX_IDLE;
        if (tx_cycle == t_quiet + 20) rx_on = 1'b0;
        if (tx_cycle == t_quiet + 50 && c.gate) pm_gate = 1'b1;
        if (tx_cycle + 2 == wake_at) pm_gate = 1'b0;
        if (test_enable_idle && c.gate) begin
          test_enable = (tx_cycle >= t_test) && (tx_cycle < t_test + test_cycles);
          if (tx_cycle == t_test) tests_made++;
        end
        pm_wake = (tx_cycle == wake_at);
        if (tx_cycle == rx_back) rx_on = 1'b1;
        if (tx_cycle == t_exit) begin
          tx_mode     = TX_EXIT;
          exit_blocks = c.n_blocks;
          exit_pos    = 0;
        end
        // The power unit leaves idle in the cycle after the marker, and
        // without a marker at the end
        if (drop_idle || tx_cycle + 1 == t_end) pm_idle = 1'b0;
        drop_idle = exit_marker;
      end
      if (!stall) traffic_step();
      k++;
    end
    corrupt_lane = -1;
    shift_lane   = -1;

    // A single stray comma or a bit error costs nothing, and a block is left
    // to frame on
    if (c.pause) begin
      pauses_made++;
    end else begin
      frames = (c.offset_blocks == 0 && !(c.err_word inside {0, 1} && c.first_count == 0)) ||
          c.first_count >= c.offset_blocks;
      checks += 2;
      if (offset_err_seen != offset_before + ((c.offset_blocks == 2) ? 1 : 0)) begin
        fail($sformatf(
             "%0d offset errors for %0d stray blocks",
             offset_err_seen - offset_before,
             c.offset_blocks
             ));
      end
      if (frames && (framed_seen != framed_before + 1 || markers_seen != markers_before + 1)) begin
        fail($sformatf("exit of %0d blocks from count %0d not framed", c.n_blocks, c.first_count));
      end
      exits_made++;
    end
    checks++;
    if ((lane_locked & kept) != kept || (lane_deskewed & kept) != kept) begin
      fail($sformatf(
           "lock or deskew lost in idle (locked %h deskewed %h)", lane_locked, lane_deskewed));
    end
  endtask

  function automatic idle_case_t exit_case(input int unsigned n_blocks,
                                           input int unsigned first_count, input int err_word,
                                           input int unsigned offset_blocks);
    idle_case_t c;
    c.n_blocks      = n_blocks;
    c.first_count   = first_count;
    c.err_word      = err_word;
    c.offset_blocks = offset_blocks;
    c.gate          = test_enable_idle || 1'($urandom_range(1));
    c.pause         = 1'b0;
    return c;
  endfunction

  task automatic run_idle_tests();
    idle_case_t plan[$];
    int unsigned longest;
    longest = (1 << PM_EXIT_W) - 1;
    choose_map();
    case (idle_test)
      "counts": begin
        // Every count of the first good block, for the shortest, default and
        // longest exits
        int unsigned lengths[3];
        lengths = '{PM_EXIT_MIN, PM_EXIT_DEFAULT, longest};
        foreach (lengths[i]) begin
          for (int n = 0; n < lengths[i]; n++) plan.push_back(exit_case(lengths[i], n, -1, 0));
        end
      end
      "errors": begin
        // A bit error in each word of the first valid block and in the
        // marker. Block 0 is not chosen, because its comma comes with the
        // undriven word before it on lanes away from bit offset 0.
        for (int w = 0; w <= TBLOCK_WORDS; w++) begin
          int unsigned n;
          n = $urandom_range(longest, 3);
          plan.push_back(exit_case(n, $urandom_range(n - 2, 1), w, 0));
        end
      end
      "offset": begin
        // A comma at another offset in one block, then in two in a row
        for (int i = 0; i < idle_exits; i++) begin
          int unsigned n;
          n = $urandom_range(longest, 4);
          plan.push_back(exit_case(n, $urandom_range(n - 2, 2), -1, 1 + (i % 2)));
        end
      end
      "pause": begin
        for (int i = 0; i < 2 * idle_exits; i++) begin
          plan.push_back(exit_case(PM_EXIT_DEFAULT, $urandom_range(PM_EXIT_DEFAULT - 2), -1, 0));
          plan[i].gate  = 1'b1;
          plan[i].pause = (i % 2 == 0);
        end
      end
      default: begin
        for (int i = 0; i < idle_exits; i++) begin
          int unsigned n;
          n = $urandom_range(longest, PM_EXIT_MIN);
          plan.push_back(exit_case(n, $urandom_range(n - 1), -1, 0));
        end
      end
    endcase
    foreach (plan[i]) do_idle(plan[i]);
  endtask

  initial begin
    void'($value$plusargs("skew_mode=%s", skew_mode));
    void'($value$plusargs("offset_base=%d", offset_base));
    void'($value$plusargs("dead_lanes=%d", dead_lanes));
    void'($value$plusargs("silent_lanes=%d", silent_lanes));
    void'($value$plusargs("disabled_lanes=%d", disabled_lanes));
    void'($value$plusargs("retrains=%d", retrains));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    void'($value$plusargs("error_per_mille=%d", error_per_mille));
    void'($value$plusargs("done_bound=%d", done_bound));
    void'($value$plusargs("outlier_bits=%d", outlier_bits));
    void'($value$plusargs("outlier_spread=%d", outlier_spread));
    void'($value$plusargs("stuck_lanes=%d", stuck_lanes));
    void'($value$plusargs("enable_drops=%d", enable_drops));
    void'($value$plusargs("move_test=%s", move_test));
    void'($value$plusargs("move_count=%d", move_count));
    void'($value$plusargs("marker_per_cent=%d", marker_per_cent));
    void'($value$plusargs("idle_test=%s", idle_test));
    void'($value$plusargs("idle_exits=%d", idle_exits));
    void'($value$plusargs("min_counts=%d", min_counts));
    void'($value$plusargs("valid_drop_per_cent=%d", valid_drop_per_cent));
    edge_drive        = $test$plusargs("edge_drive");
    test_enable_idle  = $test$plusargs("test_enable_idle");
    search_in_traffic = $test$plusargs("search_in_traffic");

    errors            = 0;
    checks            = 0;
    word_checks       = 0;
    marker_checks     = 0;
    check_words       = 1'b0;
    tx_cycle          = 0;
    block_word        = $urandom_range(TBLOCK_WORDS - 1);
    block_count       = TBLOCK_COUNT_W'($urandom_range(255));
    send_marker       = 1'b0;
    marker_now        = 1'b0;
    tx_mode           = TX_BLOCKS;
    moves_made        = 0;
    moves_committed   = 0;
    wraps_down        = 0;
    wraps_up          = 0;
    refusals          = 0;
    room_checks       = 0;
    move_active       = 1'b0;
    move_lane         = '0;
    move_down         = 1'b0;
    move_to_mon       = 1'b0;
    move_to_data      = 1'b0;
    move_commit       = 1'b0;
    data_noise        = '0;
    mon_noise         = '1;
    pm_idle           = 1'b0;
    pm_gate           = 1'b0;
    pm_wake           = 1'b0;
    pm_lanes          = '0;
    rx_on             = 1'b1;
    exit_blocks       = 0;
    exit_pos          = 0;
    corrupt_lane      = -1;
    shift_lane        = -1;
    xm_state          = XM_OFF;
    xm_comma_prev     = 1'b0;
    xm_framed_next    = 1'b0;
    xm_marker_now     = 1'b0;
    framed_seen       = 0;
    markers_seen      = 0;
    comma_cycles      = 0;
    offset_err_seen   = 0;
    exits_made        = 0;
    pauses_made       = 0;
    tests_made        = 0;
    valid_checks      = 0;
    lane_idx          = 0;
    held              = 1'b0;
    idle_before       = 1'b0;
    test_enable       = 1'b0;
    edge_gated        = 1'b0;
    edge_tested       = 1'b0;
    hold_checks       = 0;
    run_checks        = 0;
    hm_cycle          = 0;
    foreach (drv_hist[i]) drv_hist[i] = 1'b1;
    foreach (count_seen[i]) count_seen[i] = 0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      data_shift[p] = 0;
      mon_shift[p] = 0;
      lfsr[p] = lfsr_seed(lane_idx_t'(p));
      for (int w = 0; w < HIST_WORDS; w++) line[p][w*WORD_W+:WORD_W] = $urandom();
    end

    dead        = pick_lanes(dead_lanes, '0);
    silent      = pick_lanes(silent_lanes, dead);
    lane_enable = ~pick_lanes(disabled_lanes, dead | silent);
    live        = lane_enable & ~dead & ~silent;
    stuck       = pick_lanes(stuck_lanes, ~live);
    choose_skews();
    $display("dead %h silent %h stuck %h enabled %h", dead, silent, stuck, lane_enable);

    rst_n  = 1'b0;
    search = 1'b0;
    run_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    channel_step();

    // First training straight out of reset, without a search pulse, then
    // the idle periods while traffic runs
    train_and_check(1'b0);
    if (idle_test != "") begin
      check_words = 1'b1;
      run_idle_tests();
      check_words = 1'b0;
    end

    // Retrains with new skews, entered while traffic runs
    for (int r = 0; r < retrains; r++) begin
      if (!search_in_traffic) choose_skews();
      search_armed = search_in_traffic;
      train_and_check(1'b1);
      search_armed = 1'b0;
    end

    // Resets under traffic, then a search in the first cycle after reset
    for (int r = 0; r < resets; r++) begin
      tx_mode = TX_TRAFFIC;
      run_cycles($urandom_range(50, 10));
      @(negedge clk);
      rst_n = 1'b0;
      channel_step();
      @(negedge clk);
      rst_n   = 1'b1;
      tx_mode = TX_BLOCKS;
      channel_step();
      checks++;
      if (done !== 1'b0 || lane_locked !== '0 || out_marker !== '0) begin
        fail("state survived the reset");
      end
      choose_skews();
      train_and_check(1'b1);
    end

    checks += word_checks + marker_checks + room_checks + valid_checks + hold_checks + run_checks;
    if (word_checks == 0) fail("no words checked");
    if (idle_test != "") begin
      $display("idle: %0d exits, %0d pauses, %0d framed, %0d exit markers, %0d offset errors",
               exits_made, pauses_made, framed_seen, markers_seen, offset_err_seen);
      $display("lane clock: %0d hold checks, %0d checks in %0d test enable periods", hold_checks,
               run_checks, tests_made);
      $display("first good block by count: %p", count_seen);
      if (exits_made == 0 || framed_seen == 0) fail("no exit framed");
      if (idle_test == "pause" && pauses_made == 0) fail("no pause made");
      if (test_enable_idle && (tests_made == 0 || run_checks == 0)) begin
        fail("no idle period with the test enable high");
      end
      for (int c = 0; c < min_counts; c++) begin
        if (count_seen[c] == 0) fail($sformatf("no exit framed on a block with count %0d", c));
      end
    end
    if (move_test != "") begin
      $display("moves %0d committed %0d wraps down %0d up %0d refused %0d", moves_made,
               moves_committed, wraps_down, wraps_up, refusals);
      if (moves_committed == 0) fail("no move committed");
      if (move_test == "wraps" && (wraps_down == 0 || wraps_up == 0 || refusals < 2)) begin
        fail("the wraps and both range limits were not all reached");
      end
    end
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
