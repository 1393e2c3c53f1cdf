// ============================================================================
// tb_hsd_dll_ctl.sv : eye training testbench with PHY sampler model
// ============================================================================

module tb_hsd_dll_ctl;
  import hsd_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned SUB = 16;
  localparam int unsigned UI_SUB = CODES_PER_UI * SUB;
  localparam int unsigned DRIFT_CYCLES = 8192;
  localparam int unsigned TRAIN_BOUND = 21_000;
  localparam int unsigned TRACK_PERIOD = 4096;
  localparam int unsigned CENTRE_LIMIT = 2;
  localparam int unsigned EDGE_GUARD = 2;
  localparam int unsigned EYE_TOLERANCE = 2;
  localparam int unsigned HIST = CODE_LATENCY + 1;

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
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rx_word    (rx_word),
      .i_rx_valid   (rx_valid),
      .i_mon_word   (mon_word),
      .o_data_code  (data_code),
      .o_mon_code   (mon_code),
      .i_min_width  (min_width),
      .i_lane_enable(lane_enable),
      .i_sweep_start(sweep_start),
      .o_sweep_done (sweep_done),
      .o_lane_pass  (lane_pass),
      .i_track_en   (track_en),
      .o_retrain_req(retrain_req),
      .o_eye_lo     (eye_lo),
      .o_eye_hi     (eye_hi)
  );

  // ==========================================================================
  // PHY model
  // ==========================================================================
  // Positions are in 1/SUB of a code. A sampler at code k is inside copy n
  // of the eye when |k - (centre + 64n)| <= width/2 - 1, and then takes bit
  // (32t + i + n) of the lane's stream as bit i of word t: a code one UI
  // higher samples one bit later. Outside every copy it returns random bits.

  class lane_model;
    // Eye centre in SUB units, free to drift past 0 or 64, and width in
    // codes (0 for a lane with no eye)
    int    lane;
    int    centre;
    int    width;

    // Monitor delay-line offset in codes, code latency in cycles, and drift
    // direction in codes per DRIFT_CYCLES
    int    mon_offset;
    int    latency;
    int    drift_dir;
    int    drift_timer;

    // Applied codes by age, and the previous, current and next sent words
    code_t data_hist[HIST];
    code_t mon_hist[HIST];
    lfsr_t lfsr;
    word_t stream[3];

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

    function automatic word_t sample_word(input int code);
      int          copy;
      logic [95:0] bits;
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
      data_word    = sample_word(int'(data_hist[latency]));
      if (mon_eff < 0 || mon_eff > 127) mon_word_out = $urandom();
      else mon_word_out = sample_word(mon_eff);
    endfunction

    function automatic int data_applied();
      return int'(data_hist[latency]);
    endfunction

    // Pass window of one copy, clipped to the code range
    function automatic void window(input int copy, output int lo, output int hi);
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

  lane_model lanes     [NUM_PHY_LANES];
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
  // A code is open when either sampler set to it passes. Each run of open
  // codes that touches neither code 0 nor 127, and whose data eye is at least
  // min_width codes wide, is a candidate. Runs clear of both ends by more
  // than EDGE_GUARD codes come first, then the data eye centred nearest code
  // 64.

  typedef struct {
    bit pass;
    int copy;
    int lo;
    int hi;
    int mon_lo;
    int mon_hi;
  } choice_t;

  function automatic choice_t model_choice(input int p);
    choice_t best;
    bit      open          [NUM_CODES];
    bit      data          [NUM_CODES];
    int      best_distance;
    bit      best_clear;
    int      run_lo;
    best.pass     = 1'b0;
    best.copy     = 0;
    best_distance = 1000;
    best_clear    = 1'b0;
    if (!lane_enable[p] || silent[p]) return best;
    for (int k = 0; k < NUM_CODES; k++) begin
      int copy;
      int m;
      m       = k + lanes[p].mon_offset;
      data[k] = lanes[p].in_eye(k, copy);
      open[k] = data[k] || (m >= 0 && m < NUM_CODES && lanes[p].in_eye(m, copy));
    end
    run_lo = -1;
    for (int k = 0; k <= NUM_CODES; k++) begin
      if (k < NUM_CODES && open[k]) begin
        if (run_lo < 0) run_lo = k;
      end else if (run_lo >= 0) begin
        int hi;
        int data_lo;
        int data_hi;
        int distance;
        bit clear;
        hi      = k - 1;
        data_lo = -1;
        data_hi = -1;
        for (int c = run_lo; c <= hi; c++) begin
          if (data[c]) begin
            if (data_lo < 0) data_lo = c;
            data_hi = c;
          end
        end
        if (run_lo > 0 && hi < NUM_CODES - 1 && data_lo >= 0 &&
            data_hi - data_lo + 1 >= int'(min_width)) begin
          distance = (data_lo + data_hi >= 128) ? data_lo + data_hi - 128 : 128 - data_lo - data_hi;
          clear = (run_lo > int'(EDGE_GUARD)) && (hi < NUM_CODES - 1 - int'(EDGE_GUARD));
          if (!best.pass || (clear && !best_clear) ||
              (clear == best_clear && distance < best_distance)) begin
            best.pass     = 1'b1;
            best_clear    = clear;
            best_distance = distance;
            best.lo       = data_lo;
            best.hi       = data_hi;
          end
        end
        run_lo = -1;
      end
    end
    if (best.pass) begin
      // Data and monitor eyes of the chosen copy
      int copy;
      void'(lanes[p].in_eye(best.lo, copy));
      best.copy   = copy;
      best.mon_lo = best.lo - lanes[p].mon_offset;
      best.mon_hi = best.hi - lanes[p].mon_offset;
    end
    return best;
  endfunction

  // An eye is marginal when moving it by up to three codes changes the
  // model's choice.
  function automatic bit marginal(input int p);
    choice_t ref_choice;
    int      saved;
    bit      result;
    saved      = lanes[p].centre;
    ref_choice = model_choice(p);
    result     = 1'b0;
    for (int shift = -3 * int'(SUB); shift <= 3 * int'(SUB); shift += int'(SUB) / 2) begin
      choice_t c;
      lanes[p].centre = saved + shift;
      c               = model_choice(p);
      if (c.pass != ref_choice.pass || (c.pass && c.copy != ref_choice.copy)) result = 1'b1;
    end
    lanes[p].centre = saved;
    return result;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;
  choice_t     chosen            [NUM_PHY_LANES];
  bit          open_choice       [NUM_PHY_LANES];
  code_t       last_eye_lo       [NUM_PHY_LANES];
  code_t       last_eye_hi       [NUM_PHY_LANES];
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
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      last_eye_lo[p] <= eye_lo[p];
      last_eye_hi[p] <= eye_hi[p];
    end
    if (rst_n && tracking_check) begin
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (chosen[p].pass) begin
          int off;
          int copy;
          off = centre_offset(p);
          checks++;
          if (off > worst_offset_sub) worst_offset_sub = off;
          if (off > int'(CENTRE_LIMIT * SUB)) begin
            fail($sformatf(
                 "lane %0d data code %0d is %0d/%0d codes from centre %0d/%0d",
                 p,
                 lanes[p].data_applied(),
                 off,
                 SUB,
                 lanes[p].centre + chosen[p].copy * int'(UI_SUB),
                 SUB
                 ));
          end
          if (!lanes[p].in_eye(lanes[p].data_applied(), copy) || copy != chosen[p].copy) begin
            fail($sformatf(
                 "lane %0d data sampler at %0d outside its eye", p, lanes[p].data_applied()));
          end

          // Reported eye edges, checked whenever they change
          if (eye_lo[p] != last_eye_lo[p] || eye_hi[p] != last_eye_hi[p]) begin
            int lo;
            int hi;
            lanes[p].window(chosen[p].copy, lo, hi);
            if (lo > 0 && hi < NUM_CODES - 1) begin
              checks++;
              if (int'(eye_lo[p]) - lo > int'(EYE_TOLERANCE) ||
                  lo - int'(eye_lo[p]) > int'(EYE_TOLERANCE) ||
                  int'(eye_hi[p]) - hi > int'(EYE_TOLERANCE) ||
                  hi - int'(eye_hi[p]) > int'(EYE_TOLERANCE)) begin
                fail($sformatf(
                     "lane %0d eye reported %0d..%0d, actual %0d..%0d",
                     p,
                     eye_lo[p],
                     eye_hi[p],
                     lo,
                     hi
                     ));
              end
            end
          end
        end
      end
    end
  end

  // Every tracking move of the data code follows the target rule, with the
  // target taken as the sum of the reported edges. Clipped edges are skipped
  // because the target itself is not clipped.
  code_t step_code  [NUM_PHY_LANES];
  bit    step_armed [NUM_PHY_LANES];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      if (rst_n && track_en && sweep_done && lane_pass[p]) begin
        if (step_armed[p] && data_code[p] != step_code[p] && eye_lo[p] > 0 &&
            eye_hi[p] < NUM_CODES - 1) begin
          int target;
          int code;
          target = int'(eye_lo[p]) + int'(eye_hi[p]);
          code   = int'(step_code[p]);
          checks++;
          if (int'(data_code[p]) == code + 1 && target < 2 * code + 2) begin
            fail($sformatf("lane %0d data code stepped up from %0d with target %0d", p, code, target
                 ));
          end
          if (int'(data_code[p]) == code - 1 && target > 2 * code - 2) begin
            fail($sformatf(
                 "lane %0d data code stepped down from %0d with target %0d", p, code, target));
          end
        end
        step_code[p]  <= data_code[p];
        step_armed[p] <= 1'b1;
      end else begin
        step_armed[p] <= 1'b0;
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

  string       mode = "static";
  int unsigned track_cycles = 20_000;
  int unsigned dead_lanes = 1;
  int unsigned disabled_lanes = 1;
  int unsigned resets = 0;
  int unsigned min_width_arg = 8;
  int unsigned idle_cycles = 0;

  // Outputs stay idle after a reset until a sweep is started
  task automatic check_idle(input int unsigned n);
    for (int c = 0; c < n; c++) begin
      run_cycles(1);
      checks++;
      if (sweep_done !== 1'b0 || lane_pass !== '0 || retrain_req !== 1'b0) begin
        fail($sformatf("output active %0d cycles after reset without a sweep", c + 1));
      end
    end
  endtask

  task automatic place_eye(input int p);
    lane_model l;
    l = lanes[p];
    do begin
      case (mode)
        "near_ends": begin
          // Centre within 6 codes of a UI boundary, so one copy hugs an end
          l.width = $urandom_range(40, 14);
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
    end while (marginal(
        p
    ));
  endtask

  task automatic setup_lanes();
    phy_mask_t dead;
    dead   = '0;
    silent = '0;
    for (int k = 0; k < dead_lanes; k++) dead[$urandom_range(NUM_PHY_LANES-1)] = 1'b1;
    lane_enable = '1;
    for (int k = 0; k < disabled_lanes; k++) lane_enable[$urandom_range(NUM_PHY_LANES-1)] = 1'b0;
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
    if (dead_lanes > 1) silent[$urandom_range(NUM_PHY_LANES-1)] = 1'b1;
    $display("lane  centre  width  mon_off  latency  enabled");
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      $display("%4d  %6.2f  %5d  %7d  %7d  %7b", p, real'(lanes[p].centre) / SUB, lanes[p].width,
               lanes[p].mon_offset, lanes[p].latency, lane_enable[p]);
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
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      chosen[p]      = model_choice(p);
      open_choice[p] = !exact && lane_enable[p] && !silent[p] && lanes[p].width > 0 && marginal(p);
    end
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
      // After drift the eye may sit where the choice is open; follow the DUT
      if (open_choice[p]) begin
        $display("cycle %0d: lane %0d eye is marginal, pass %0b", cycle, p, lane_pass[p]);
        chosen[p].pass = lane_pass[p];
      end
      if (lane_pass[p] !== chosen[p].pass) begin
        fail($sformatf(
             "lane %0d pass %0b expected %0b (model copy %0d, %0d..%0d, centre %0d/%0d)",
             p,
             lane_pass[p],
             chosen[p].pass,
             chosen[p].copy,
             chosen[p].lo,
             chosen[p].hi,
             lanes[p].centre,
             SUB
             ));
        continue;
      end
      if (!chosen[p].pass) continue;
      if (!exact) begin
        // Drift moved the eye during the sweep: the data code must be in the
        // copy the model chose at the start, or in any copy if that choice
        // was open.
        int copy;
        checks++;
        if (!lanes[p].in_eye(int'(data_code[p]), copy)) begin
          fail($sformatf("lane %0d trained code %0d outside every eye", p, data_code[p]));
          continue;
        end
        if (!open_choice[p] && copy != chosen[p].copy) begin
          fail($sformatf("lane %0d trained on copy %0d, expected %0d", p, copy, chosen[p].copy));
        end
        chosen[p].copy = copy;
      end else begin
        int exp_code;
        int exp_mon;
        exp_code = (chosen[p].lo + chosen[p].hi) / 2;
        exp_mon  = (chosen[p].mon_lo + chosen[p].mon_hi) / 2;
        checks += 4;
        if (data_code[p] != code_t'(exp_code)) begin
          fail($sformatf("lane %0d data code %0d expected %0d", p, data_code[p], exp_code));
        end
        if (mon_code[p] != code_t'(exp_mon)) begin
          fail($sformatf("lane %0d monitor code %0d expected %0d", p, mon_code[p], exp_mon));
        end
        if (eye_lo[p] != code_t'(chosen[p].lo) || eye_hi[p] != code_t'(chosen[p].hi)) begin
          fail($sformatf(
               "lane %0d eye %0d..%0d expected %0d..%0d",
               p,
               eye_lo[p],
               eye_hi[p],
               chosen[p].lo,
               chosen[p].hi
               ));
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
    void'($value$plusargs("idle_cycles=%d", idle_cycles));

    errors           = 0;
    checks           = 0;
    cycle            = 0;
    retrains_seen    = 0;
    worst_offset_sub = 0;
    tracking_check   = 1'b0;
    prbs_mode        = 1'b1;
    min_width        = code_t'(min_width_arg);
    for (int p = 0; p < NUM_PHY_LANES; p++) lanes[p] = new(p);
    setup_lanes();

    rst_n       = 1'b0;
    sweep_start = 1'b0;
    track_en    = 1'b0;
    run_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    phy_step();
    check_idle(idle_cycles);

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
      check_idle(idle_cycles);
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
