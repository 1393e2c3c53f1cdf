// ============================================================================
// tb_hsd_dll_ctl_drift.sv : data code against a continuously drifting eye
// ============================================================================

module tb_hsd_dll_ctl_drift;
  import hsd_pkg::*;
  import hsd_dll_ctl_pkg::limit_t;

  localparam int unsigned DRIFT_CYCLES = 8192;
  localparam int unsigned TRAIN_BOUND = 60_000;
  localparam int unsigned LINK_DELAY = 7_000;
  localparam int unsigned REFRESH = 6_144;
  localparam int unsigned WAKE_CYCLES = 200;
  localparam int unsigned STAY = 1_536;
  localparam int unsigned VALID_LAG = 8;
  localparam real CENTRE_LIMIT = 2.0;
  localparam int unsigned HIST = CODE_LATENCY + 1;
  localparam int unsigned FIRST_UPDATE = 4_097;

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
  logic       sweep_start;
  logic       sweep_done;
  phy_mask_t  lane_pass;
  logic       track_en;
  logic       retrain_req;
  phy_codes_t eye_lo;
  phy_codes_t eye_hi;
  logic       retrain_move;
  phy_mask_t  move_done;
  phy_mask_t  move_fail;
  logic       move_active;
  lane_idx_t  move_lane;
  logic       move_down;
  logic       move_to_mon;
  logic       move_to_data;
  logic       move_commit;
  logic       pm_idle;
  logic       pm_catch_up;
  logic       move_hold;
  logic       move_urgent;

  always #5 clk = !clk;

  hsd_dll_ctl u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rx_word       (rx_word),
      .i_rx_valid      (rx_valid),
      .i_mon_word      (mon_word),
      .o_data_code     (data_code),
      .o_mon_code      (mon_code),
      .i_min_width     (code_t'(8)),
      .i_mismatch_limit(limit_t'(0)),
      .i_lane_enable   ('1),
      .i_sweep_start   (sweep_start),
      .o_sweep_done    (sweep_done),
      .o_lane_pass     (lane_pass),
      .i_track_en      (track_en),
      .o_retrain_req   (retrain_req),
      .o_eye_lo        (eye_lo),
      .o_eye_hi        (eye_hi),
      .o_retrain_move  (retrain_move),
      .o_move_done     (move_done),
      .o_move_fail     (move_fail),
      .o_move_active   (move_active),
      .o_move_lane     (move_lane),
      .o_move_down     (move_down),
      .o_move_to_mon   (move_to_mon),
      .o_move_to_data  (move_to_data),
      .o_move_commit   (move_commit),
      .i_move_room_down('1),
      .i_move_room_up  ('1),
      .i_pm_idle       (pm_idle),
      .i_pm_catch_up   (pm_catch_up),
      .o_move_hold     (move_hold),
      .o_move_urgent   (move_urgent)
  );

  // ==========================================================================
  // PHY model
  // ==========================================================================
  // The eye centre moves continuously, centre0 + rate * cycle. A sampler at
  // code k is inside copy n when |k - (centre + 64n)| <= width/2 - 1, and
  // then takes bit (32t + i + n) of the lane's stream as bit i of word t.
  // Outside every copy it returns random bits.

  class lane_model;
    real   centre0;
    real   rate;
    int    width;
    int    mon_offset;
    code_t data_hist[HIST];
    code_t mon_hist [HIST];
    lfsr_t lfsr;
    word_t stream   [5];

    function new(input int p);
      lfsr = lfsr_seed(lane_idx_t'(p));
      for (int h = 0; h < HIST; h++) begin
        data_hist[h] = '0;
        mon_hist[h]  = '0;
      end
      for (int s = 0; s < 5; s++) stream[s] = $urandom();
    endfunction

    function automatic real centre(input longint t);
      return centre0 + rate * real'(t);
    endfunction

    function automatic bit in_eye(input int code, input longint t, output int copy);
      real e;
      real d;
      e    = centre(t);
      copy = $rtoi($floor((real'(code) - e) / real'(CODES_PER_UI) + 0.5));
      d    = real'(code) - (e + real'(CODES_PER_UI * copy));
      if (d < 0.0) d = -d;
      return d <= real'(width) / 2.0 - 1.0;
    endfunction

    function automatic word_t sample_word(input int code, input longint t);
      int          copy;
      logic [95:0] bits;
      if (code < 0 || code >= NUM_CODES) return $urandom();
      if (!in_eye(code, t, copy)) return $urandom();
      if (copy < -1 || copy > 1) return $urandom();
      bits = {stream[4], stream[3], stream[2]};
      return bits[32+copy+:32];
    endfunction

    // Distance of the applied data code to the nearest eye centre
    function automatic real distance(input longint t);
      real d;
      int  copy;
      copy =
          $rtoi($floor((real'(data_hist[CODE_LATENCY]) - centre(t)) / real'(CODES_PER_UI) + 0.5));
      d = real'(data_hist[CODE_LATENCY]) - (centre(t) + real'(CODES_PER_UI * copy));
      return (d < 0.0) ? -d : d;
    endfunction

    function automatic void step(input code_t data_out, input code_t mon_out, input bit prbs,
                                 input longint t, output word_t data_word,
                                 output word_t mon_out_word);
      for (int s = 0; s < 4; s++) stream[s] = stream[s+1];
      if (prbs) begin
        stream[4] = lfsr_word(lfsr);
        lfsr      = lfsr_next(lfsr);
      end else begin
        stream[4] = $urandom();
      end
      for (int h = HIST - 1; h > 0; h--) begin
        data_hist[h] = data_hist[h-1];
        mon_hist[h]  = mon_hist[h-1];
      end
      data_hist[0] = data_out;
      mon_hist[0]  = mon_out;
      data_word    = sample_word(int'(data_hist[CODE_LATENCY]), t);
      mon_out_word = sample_word(int'(mon_hist[CODE_LATENCY]) + mon_offset, t);
    endfunction
  endclass

  lane_model   lanes        [NUM_PHY_LANES];
  longint      cycle;
  bit          prbs_mode;
  int unsigned quiet;
  int unsigned errors;
  string       scenario;
  int unsigned run_length;
  int unsigned idle_periods;
  real         worst;
  int          worst_lane;
  longint      worst_cycle;
  bit          measure;
  longint      done_cycle;
  longint      walk_cycle;
  code_t       park_code;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // One cycle of the PHY and of the distance check
  task automatic phy_step();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      word_t d;
      word_t m;
      lanes[p].step(data_code[p], mon_code[p], prbs_mode, cycle, d, m);
      rx_word[p]  = d;
      mon_word[p] = m;
      rx_valid[p] = (quiet == 0);
      if (measure && !pm_idle && lane_pass[p]) begin
        real gap;
        gap = lanes[p].distance(cycle);
        if (gap > worst) begin
          worst       = gap;
          worst_lane  = p;
          worst_cycle = cycle;
        end
      end
    end
    if (sweep_done && done_cycle < 0) begin
      done_cycle = cycle;
      park_code  = mon_code[0];
    end
    if (done_cycle >= 0 && walk_cycle < 0 && mon_code[0] != park_code) walk_cycle = cycle;
    if (retrain_req) fail("retrain request");
    if (move_active) fail("eye-copy move started");
  endtask

  task automatic run_cycles(input int unsigned n);
    repeat (n) begin
      @(negedge clk);
      cycle++;
      phy_step();
    end
  endtask

  // ==========================================================================
  // Channels
  // ==========================================================================
  // link: every lane drifts up at the limit from reset, width 24, monitor
  // offset 0, lane p centred at 40 + p/18 in cycle 21,000.
  // idle: every lane drifts up or down at the limit, widths 20 to 40,
  // monitor offsets -4 to 4, centres 56 to 72 in cycle 21,000.

  task automatic setup_lanes();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      lanes[p] = new(p);
      if (scenario == "link") begin
        lanes[p].rate       = 1.0 / real'(DRIFT_CYCLES);
        lanes[p].width      = 24;
        lanes[p].mon_offset = 0;
        lanes[p].centre0    = 40.0 + real'(p) / 18.0 - 21000.0 / real'(DRIFT_CYCLES);
      end else begin
        lanes[p].rate = ($urandom_range(1) ? 1.0 : -1.0) / real'(DRIFT_CYCLES);
        lanes[p].width = $urandom_range(40, 20);
        lanes[p].mon_offset = int'($urandom_range(8)) - 4;
        lanes[p].centre0 = 56.0 + real'($urandom_range(16000)) / 1000.0 - lanes[p].rate * 21000.0;
      end
      $display("lane %0d: width %0d, monitor offset %0d, centre %.3f in cycle 21000, rate %.7f", p,
               lanes[p].width, lanes[p].mon_offset, lanes[p].centre(21000), lanes[p].rate);
    end
  endtask

  // ==========================================================================
  // Idle pattern
  // ==========================================================================
  // Active stretches of at least the stay time, idle periods up to the
  // refresh bound plus the wake, and a catch-up pulse in the first active
  // cycle. RX valid falls a few cycles into idle and returns before its end.

  task automatic idle_round();
    int unsigned active;
    int unsigned idle;
    active = $urandom_range(STAY + 2_500, STAY + 100);
    idle = $urandom_range(3) == 0 ? $urandom_range(REFRESH + WAKE_CYCLES, 1_000) :
        REFRESH + WAKE_CYCLES - $urandom_range(40);
    run_cycles(active);
    @(negedge clk);
    cycle++;
    pm_idle = 1'b1;
    phy_step();
    run_cycles(VALID_LAG);
    quiet = 1;
    run_cycles(idle - VALID_LAG - 40);
    quiet = 0;
    run_cycles(39);
    @(negedge clk);
    cycle++;
    pm_idle     = 1'b0;
    pm_catch_up = 1'b1;
    phy_step();
    @(negedge clk);
    cycle++;
    pm_catch_up = 1'b0;
    phy_step();
    idle_periods++;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned waited;
    int unsigned link_cycle;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "link";
    if (!$value$plusargs("cycles=%d", run_length)) run_length = 100_000;
    errors       = 0;
    cycle        = 0;
    quiet        = 0;
    worst        = 0.0;
    worst_lane   = -1;
    worst_cycle  = 0;
    measure      = 1'b0;
    done_cycle   = -1;
    walk_cycle   = -1;
    idle_periods = 0;
    prbs_mode    = 1'b1;
    rst_n        = 1'b0;
    sweep_start  = 1'b0;
    track_en     = 1'b0;
    pm_idle      = 1'b0;
    pm_catch_up  = 1'b0;
    setup_lanes();
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      rx_word[p]  = '0;
      mon_word[p] = '0;
      rx_valid[p] = 1'b1;
    end
    run_cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    run_cycles(20);

    // Training
    @(negedge clk);
    cycle++;
    sweep_start = 1'b1;
    phy_step();
    @(negedge clk);
    cycle++;
    sweep_start = 1'b0;
    phy_step();
    waited = 0;
    while (!sweep_done && waited < TRAIN_BOUND) begin
      run_cycles(1);
      waited++;
    end
    if (!sweep_done) fail("training did not finish");
    if (lane_pass != '1) fail($sformatf("lanes passed %05h", lane_pass));
    $display("cycle %0d: training done", cycle);

    // Link-up, then traffic with or without idle
    run_cycles(LINK_DELAY + $urandom_range(2_000));
    prbs_mode = 1'b0;
    @(negedge clk);
    cycle++;
    track_en = 1'b1;
    measure = 1'b1;
    link_cycle = int'(cycle);
    phy_step();
    $display("cycle %0d: link up", cycle);
    if (scenario == "idle") begin
      while (cycle < link_cycle + run_length) idle_round();
    end else begin
      run_cycles(run_length);
    end

    if (walk_cycle != done_cycle + FIRST_UPDATE) begin
      fail($sformatf(
           "first update walk in cycle %0d, training done in cycle %0d", walk_cycle, done_cycle));
    end
    $display("worst distance %.3f codes, lane %0d, cycle %0d, over %0d idle periods", worst,
             worst_lane, worst_cycle, idle_periods);
    if (worst >= CENTRE_LIMIT) begin
      fail($sformatf("data code of lane %0d was %.3f codes from the eye centre", worst_lane, worst
           ));
    end
    if (errors == 0) $display("TEST PASSED (worst %.3f)", worst);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
