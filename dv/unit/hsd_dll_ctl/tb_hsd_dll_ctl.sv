// ============================================================================
// tb_hsd_dll_ctl.sv : eye training testbench with PHY sampler model
// ============================================================================

module tb_hsd_dll_ctl;
  import hsd_pkg::*;

  localparam int unsigned WATCHDOG      = 2_000_000;
  localparam int unsigned SUB           = 16;
  localparam int unsigned UI_SUB        = CODES_PER_UI * SUB;
  localparam int unsigned DRIFT_CYCLES  = 8192;
  localparam int unsigned TRAIN_BOUND   = 21_000;
  localparam int unsigned TRACK_PERIOD  = 4096;
  localparam int unsigned CENTRE_LIMIT  = 2;
  localparam int unsigned EDGE_GUARD    = 2;
  localparam int unsigned HIST          = CODE_LATENCY + 1;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic       clk = 1'b0;
  logic       rst_n;
  phy_words_t rx_word;
  phy_mask_t  rx_valid;
  phy_words_t mon_word;
  phy_codes_t data_code;
  phy_codes_t mon_code;
  code_t      min_width;
  phy_mask_t  lane_enable;
  logic       sweep_start;
  logic       sweep_done;
  phy_mask_t  lane_pass;
  logic       track_en;
  logic       retrain_req;
  phy_codes_t eye_lo;
  phy_codes_t eye_hi;

  always #5 clk = !clk;

  hsd_dll_ctl u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_rx_word     (rx_word),
    .i_rx_valid    (rx_valid),
    .i_mon_word    (mon_word),
    .o_data_code   (data_code),
    .o_mon_code    (mon_code),
    .i_min_width   (min_width),
    .i_lane_enable (lane_enable),
    .i_sweep_start (sweep_start),
    .o_sweep_done  (sweep_done),
    .o_lane_pass   (lane_pass),
    .i_track_en    (track_en),
    .o_retrain_req (retrain_req),
    .o_eye_lo      (eye_lo),
    .o_eye_hi      (eye_hi)
  );

  // ==========================================================================
  // PHY model
  // ==========================================================================
  // Positions are in 1/SUB of a code. A sampler at code k is inside copy n
  // of the eye when |k - (centre + 64n)| <= width/2 - 1, and then takes bit
  // (32t + i + n) of the lane's stream as bit i of word t: a code one UI
  // higher samples one bit later. Outside every copy it returns random bits.

  class lane_model;
    int     lane;
    int     centre;       // SUB units, may drift past 0 or 64
    int     width;        // codes, 0 for a lane with no eye
    int     mon_offset;   // codes added to the monitor code
    int     latency;      // cycles until a new code takes effect
    int     drift_dir;    // -1, 0 or +1 code per DRIFT_CYCLES
    int     drift_timer;
    code_t  data_hist[HIST];
    code_t  mon_hist[HIST];
    lfsr_t  lfsr;
    word_t  stream[3];    // previous, current, next

    function new(input int p);
      lane        = p;
      lfsr        = lfsr_seed(lane_idx_t'(p));
      drift_timer = 0;
      for (int h = 0; h < HIST; h++) begin
        data_hist[h] = '0;
        mon_hist[h]  = '0;
      end
      for (int s = 0; s < 3; s++) stream[s] = $urandom();
    endfunction

    // Copy of the eye whose centre is nearest code k (in SUB units)
    function automatic int nearest_copy(input int k_sub);
      int d;
      d = k_sub - centre;
      if (d >= 0) return (d + UI_SUB / 2) / UI_SUB;
      return -((-d + UI_SUB / 2 - 1) / UI_SUB);
    endfunction

    function automatic bit in_eye(input int code, output int copy);
      int k_sub;
      int d;
      if (width == 0) return 1'b0;
      k_sub = code * SUB;
      copy  = nearest_copy(k_sub);
      d     = k_sub - (centre + copy * UI_SUB);
      if (d < 0) d = -d;
      return (2 * d <= SUB * width - 2 * SUB);
    endfunction

    function automatic word_t sample(input int code);
      int           copy;
      logic [95:0]  bits;
      if (!in_eye(code, copy)) return $urandom();
      bits = {stream[2], stream[1], stream[0]};
      return bits[32+copy+:32];
    endfunction

    // One cycle: new transmit word, drift, then both samplers
    function automatic void step(input code_t data_out, input code_t mon_out, input bit prbs,
                                 output word_t data_word, output word_t mon_word_out);
      int mon_eff;
      stream[0] = stream[1];
      stream[1] = stream[2];
      if (prbs) begin
        stream[2] = lfsr_word(lfsr);
        lfsr      = lfsr_next(lfsr);
      end else begin
        stream[2] = $urandom();
      end
      if (drift_dir != 0) begin
        drift_timer++;
        if (drift_timer == DRIFT_CYCLES / SUB) begin
          drift_timer = 0;
          centre += drift_dir;
        end
      end
      for (int h = HIST - 1; h > 0; h--) begin
        data_hist[h] = data_hist[h-1];
        mon_hist[h]  = mon_hist[h-1];
      end
      data_hist[0] = data_out;
      mon_hist[0]  = mon_out;
      mon_eff      = int'(mon_hist[latency]) + mon_offset;
      data_word    = sample(int'(data_hist[latency]));
      if (mon_eff < 0 || mon_eff > 127) mon_word_out = $urandom();
      else mon_word_out = sample(mon_eff);
    endfunction

    function automatic int data_applied();
      return int'(data_hist[latency]);
    endfunction

    // Pass window of one copy, clipped to the code range
    function automatic void window(input int copy, output int lo, output int hi);
      int c;
      lo = 128;
      hi = -1;
      for (int k = 0; k < NUM_CODES; k++) begin
        int n;
        if (in_eye(k, n) && n == copy) begin
          if (lo == 128) lo = k;
          hi = k;
        end
      end
    endfunction
  endclass

  lane_model lanes[NUM_PHY_LANES];
  bit        prbs_mode;
  phy_mask_t silent;

  task automatic phy_step();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      word_t d;
      word_t m;
      lanes[p].step(data_code[p], mon_code[p], prbs_mode, d, m);
      rx_word[p]  = d;
      mon_word[p] = m;
      rx_valid[p] = !silent[p];
    end
  endtask

  // ==========================================================================
  // Training model
  // ==========================================================================
  // Among the copies whose window touches neither code 0 nor 127 and is at
  // least min_width wide, the one centred nearest code 64.

  typedef struct {
    bit pass;
    int copy;
    int lo;
    int hi;
  } choice_t;

  function automatic choice_t model_choice(input int p);
    choice_t best;
    int      best_distance;
    best.pass = 1'b0;
    best_distance = 1000;
    if (!lane_enable[p] || silent[p]) return best;
    for (int n = -1; n <= 2; n++) begin
      int lo;
      int hi;
      int distance;
      lanes[p].window(n, lo, hi);
      if (hi < 0) continue;
      if (lo == 0 || hi == NUM_CODES - 1) continue;
      if (hi - lo + 1 < int'(min_width)) continue;
      distance = lo + hi - 128;
      if (distance < 0) distance = -distance;
      if (distance < best_distance) begin
        best_distance = distance;
        best.pass = 1'b1;
        best.copy = n;
        best.lo   = lo;
        best.hi   = hi;
      end
    end
    return best;
  endfunction

  // Rejects eyes whose choice a drift of a few codes could change
  function automatic bit marginal(input int p);
    int dists[$];
    if (lanes[p].width == 0) return 1'b0;
    for (int n = -1; n <= 2; n++) begin
      int lo;
      int hi;
      int lo_sub;
      int hi_sub;
      lo_sub = lanes[p].centre + n * int'(UI_SUB) - (SUB * lanes[p].width / 2 - SUB);
      hi_sub = lanes[p].centre + n * int'(UI_SUB) + (SUB * lanes[p].width / 2 - SUB);
      lo     = (lo_sub >= 0) ? (lo_sub + SUB - 1) / SUB : -((-lo_sub) / SUB);
      hi     = (hi_sub >= 0) ? hi_sub / SUB : -((-hi_sub + SUB - 1) / SUB);
      if (hi < 0 || lo > 127) continue;
      if ((lo >= -3 && lo <= 4) || (hi >= 123 && hi <= 130)) return 1'b1;
      if (lo > 0 && hi < 127) begin
        if (hi - lo + 1 >= int'(min_width) - 3 && hi - lo + 1 <= int'(min_width) + 3) return 1'b1;
        if (hi - lo + 1 >= int'(min_width)) begin
          dists.push_back((lo + hi - 128 < 0) ? 128 - lo - hi : lo + hi - 128);
        end
      end
    end
    if (dists.size() == 2 && (dists[0] - dists[1] <= 6 && dists[1] - dists[0] <= 6)) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;
  choice_t     chosen[NUM_PHY_LANES];
  bit          tracking_check;
  int unsigned retrains_seen;
  int unsigned worst_offset_sub;
  int unsigned track_start_cycle;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Offset of the applied data code from the centre of its copy, SUB units
  function automatic int centre_offset(input int p);
    int k_sub;
    int d;
    k_sub = lanes[p].data_applied() * SUB;
    d     = k_sub - (lanes[p].centre + chosen[p].copy * int'(UI_SUB));
    return (d < 0) ? -d : d;
  endfunction

  // While traffic runs, every passing lane samples inside its chosen copy
  // within CENTRE_LIMIT codes of the centre.
  always @(posedge clk) begin
    cycle++;
    if (rst_n && tracking_check) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (chosen[p].pass) begin
          int off;
          int copy;
          off = centre_offset(p);
          checks++;
          if (off > worst_offset_sub) worst_offset_sub = off;
          if (off > int'(CENTRE_LIMIT * SUB)) begin
            fail($sformatf("lane %0d data code %0d is %0d/%0d codes from centre %0d/%0d", p,
                           lanes[p].data_applied(), off, SUB,
                           lanes[p].centre + chosen[p].copy * int'(UI_SUB), SUB));
          end
          if (!lanes[p].in_eye(lanes[p].data_applied(), copy) || copy != chosen[p].copy) begin
            fail($sformatf("lane %0d data sampler at %0d outside its eye", p,
                           lanes[p].data_applied()));
          end
        end
      end
    end
  end

  // Edge of the chosen data eye nearest either end of the range, in codes
  function automatic int end_margin(input int p);
    int lo;
    int hi;
    lanes[p].window(chosen[p].copy, lo, hi);
    // Both samplers are measured, so take the worse of the two
    begin
      int mlo;
      int mhi;
      mlo = lo - lanes[p].mon_offset;
      mhi = hi - lanes[p].mon_offset;
      if (mlo < lo) lo = mlo;
      if (mhi > hi) hi = mhi;
    end
    return (lo < NUM_CODES - 1 - hi) ? lo : NUM_CODES - 1 - hi;
  endfunction

  // ==========================================================================
  // Scenario
  // ==========================================================================

  string       mode           = "static";
  int unsigned track_cycles   = 20_000;
  int unsigned dead_lanes     = 1;
  int unsigned disabled_lanes = 1;
  int unsigned resets         = 0;
  int unsigned min_width_arg  = 8;

  task automatic place_eye(input int p);
    lane_model l;
    l = lanes[p];
    do begin
      case (mode)
        "near_ends": begin
          // Centre within 6 codes of a UI boundary, so one copy hugs an end
          l.width  = $urandom_range(40, 14);
          l.centre = ($urandom_range(1) ? $urandom_range(6, 1) : $urandom_range(63, 58)) * SUB +
              $urandom_range(SUB - 1);
        end
        "wide": begin
          // Wide eye whose chosen copy sits near one end, drifting toward it
          l.width  = $urandom_range(60, 40);
          l.centre = $urandom_range(63) * SUB + $urandom_range(SUB - 1);
        end
        default: begin
          l.width  = $urandom_range(48, 10);
          l.centre = $urandom_range(63) * SUB;
        end
      endcase
    end while (marginal(p));
  endtask

  task automatic setup_lanes();
    phy_mask_t dead;
    dead   = '0;
    silent = '0;
    for (int k = 0; k < dead_lanes; k++) dead[$urandom_range(NUM_PHY_LANES - 1)] = 1'b1;
    lane_enable = '1;
    for (int k = 0; k < disabled_lanes; k++) lane_enable[$urandom_range(NUM_PHY_LANES - 1)] = 1'b0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      lanes[p].mon_offset = $urandom_range(8) - 4;
      lanes[p].latency    = $urandom_range(CODE_LATENCY, 1);
      lanes[p].drift_dir  = 0;
      if (dead[p]) begin
        lanes[p].width  = 0;
        lanes[p].centre = 0;
      end else begin
        place_eye(p);
      end
    end
    if (dead_lanes > 1) silent[$urandom_range(NUM_PHY_LANES - 1)] = 1'b1;
    $display("lane  centre  width  mon_off  latency  enabled");
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      $display("%4d  %6.2f  %5d  %7d  %7d  %7b", p, real'(lanes[p].centre) / SUB,
               lanes[p].width, lanes[p].mon_offset, lanes[p].latency, lane_enable[p]);
    end
  endtask

  // Drift of one code per DRIFT_CYCLES. In the wide-eye mode every lane
  // drifts toward the end nearest its chosen copy.
  task automatic set_drift();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (mode == "static") begin
        lanes[p].drift_dir = 0;
      end else if (mode == "wide" && chosen[p].pass) begin
        lanes[p].drift_dir = (chosen[p].lo < NUM_CODES - 1 - chosen[p].hi) ? -1 : 1;
      end else begin
        lanes[p].drift_dir = $urandom_range(1) ? 1 : -1;
      end
    end
  endtask

  task automatic run_cycles(input int unsigned n);
    repeat (n) begin
      @(negedge clk);
      phy_step();
    end
  endtask

  // Sweep, then compare the result with the training model
  task automatic train(input bit exact);
    int unsigned waited;
    tracking_check = 1'b0;
    track_en       = 1'b0;
    prbs_mode      = 1'b1;
    for (int p = 0; p < NUM_PHY_LANES; p++) chosen[p] = model_choice(p);
    @(negedge clk);
    sweep_start = 1'b1;
    phy_step();
    @(negedge clk);
    sweep_start = 1'b0;
    phy_step();
    waited = 2;
    while (!sweep_done && waited < TRAIN_BOUND) begin
      run_cycles(1);
      waited++;
    end
    checks++;
    if (!sweep_done) begin
      fail($sformatf("sweep not done after %0d cycles", TRAIN_BOUND));
      return;
    end
    $display("cycle %0d: sweep done after %0d cycles", cycle, waited);
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      checks++;
      if (lane_pass[p] !== chosen[p].pass) begin
        fail($sformatf("lane %0d pass %0b expected %0b", p, lane_pass[p], chosen[p].pass));
        continue;
      end
      if (!chosen[p].pass) continue;
      if (!exact) begin
        // Drift moved the eye during the sweep: take the copy the data code
        // landed in, which must be a whole eye clear of both ends.
        int copy;
        int lo;
        int hi;
        checks++;
        if (!lanes[p].in_eye(int'(data_code[p]), copy)) begin
          fail($sformatf("lane %0d trained code %0d outside every eye", p, data_code[p]));
          continue;
        end
        lanes[p].window(copy, lo, hi);
        if (lo == 0 || hi == NUM_CODES - 1) begin
          fail($sformatf("lane %0d trained on copy %0d..%0d at a range end", p, lo, hi));
        end
        chosen[p].copy = copy;
        chosen[p].lo   = lo;
        chosen[p].hi   = hi;
      end else begin
        int exp_code;
        int exp_mon;
        exp_code = (chosen[p].lo + chosen[p].hi) / 2;
        exp_mon  = exp_code - lanes[p].mon_offset;
        checks += 4;
        if (data_code[p] != code_t'(exp_code)) begin
          fail($sformatf("lane %0d data code %0d expected %0d", p, data_code[p], exp_code));
        end
        if (mon_code[p] != code_t'(exp_mon)) begin
          fail($sformatf("lane %0d monitor code %0d expected %0d", p, mon_code[p], exp_mon));
        end
        if (eye_lo[p] != code_t'(chosen[p].lo) || eye_hi[p] != code_t'(chosen[p].hi)) begin
          fail($sformatf("lane %0d eye %0d..%0d expected %0d..%0d", p, eye_lo[p], eye_hi[p],
                         chosen[p].lo, chosen[p].hi));
        end
      end
    end
  endtask

  // Traffic with drift. A retrain request must come only when an edge is
  // near an end, and must come before an edge reaches one.
  task automatic track(input int unsigned n);
    int unsigned since_retrain_need;
    prbs_mode = 1'b0;
    @(negedge clk);
    track_en = 1'b1;
    phy_step();
    // The code settles within an update of the drift starting
    tracking_check     = 1'b1;
    since_retrain_need = 0;
    for (int c = 0; c < n; c++) begin
      @(negedge clk);
      phy_step();
      if (retrain_req) begin
        bit near;
        near = 1'b0;
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          if (chosen[p].pass && end_margin(p) <= int'(EDGE_GUARD) + 2) near = 1'b1;
        end
        checks++;
        if (!near) fail("retrain requested with every edge clear of the range ends");
        retrains_seen++;
        $display("cycle %0d: retrain requested, sweeping again", cycle);
        run_cycles(20);
        train(1'b0);
        prbs_mode = 1'b0;
        @(negedge clk);
        track_en = 1'b1;
        phy_step();
        tracking_check     = 1'b1;
        since_retrain_need = 0;
      end else begin
        bit need;
        need = 1'b0;
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          if (chosen[p].pass && end_margin(p) < int'(EDGE_GUARD)) need = 1'b1;
        end
        if (need) since_retrain_need++;
        checks++;
        if (since_retrain_need > 2 * TRACK_PERIOD) begin
          fail("an eye edge passed the guard band without a retrain request");
          since_retrain_need = 0;
        end
      end
    end
    tracking_check = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("track_cycles=%d", track_cycles));
    void'($value$plusargs("dead_lanes=%d", dead_lanes));
    void'($value$plusargs("disabled_lanes=%d", disabled_lanes));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("min_width=%d", min_width_arg));

    errors            = 0;
    checks            = 0;
    cycle             = 0;
    retrains_seen     = 0;
    worst_offset_sub  = 0;
    tracking_check    = 1'b0;
    prbs_mode         = 1'b1;
    min_width         = code_t'(min_width_arg);
    for (int p = 0; p < NUM_PHY_LANES; p++) lanes[p] = new(p);
    setup_lanes();

    rst_n       = 1'b0;
    sweep_start = 1'b0;
    track_en    = 1'b0;
    run_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    phy_step();

    // Static eyes give exact results
    train(1'b1);
    set_drift();
    if (errors == 0) track(track_cycles);

    // Reset under traffic, then a sweep in the first cycle after it
    for (int r = 0; r < resets && errors == 0; r++) begin
      @(negedge clk);
      rst_n = 1'b0;
      phy_step();
      @(negedge clk);
      rst_n = 1'b1;
      phy_step();
      checks++;
      if (sweep_done !== 1'b0 || lane_pass !== '0 || retrain_req !== 1'b0) begin
        fail("training state survived the reset");
      end
      for (int p = 0; p < NUM_PHY_LANES; p++) lanes[p].drift_dir = 0;
      train(1'b1);
      set_drift();
      track(track_cycles / 2);
    end

    $display("worst data code offset %0d/%0d codes, %0d retrains", worst_offset_sub, SUB,
             retrains_seen);
    if (checks == 0) fail("no checks made");
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
