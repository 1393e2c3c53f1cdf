// ============================================================================
// tb_hsd_pm_bonded.sv : bonded receive idle on 36 lanes
// ============================================================================

`define CHECK(cond, text) \
  begin \
    check_count++; \
    if (!(cond)) fail($sformatf text); \
  end

module tb_hsd_pm_bonded;
  import hsd_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int NUM_MODULES = 2;
  localparam int NUM_LANES = NUM_MODULES * NUM_PHY_LANES;
  localparam int WATCHDOG = 2_000_000;
  localparam lane_idx_t NO_LANE = '1;
  localparam int NUM_LINKS = 5;
  localparam int LINK_BONDED = 0;

  typedef logic [NUM_LANES-1:0] lanes_t;

  int unsigned                      error_count;
  int unsigned                      check_count;
  longint                           cyc;
  string                            scenario;
  int                               rounds;
  int                               cycles;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                             clk;
  logic                             rst_n;
  logic                             active;
  logic                             enable;
  pm_exit_t                         own_blocks;
  logic                             rx_idle_flit;
  lane_map_t      [NUM_MODULES-1:0] rx_map;
  logic                             rx_half;
  logic                             rx_fec;
  lane_idx_t      [NUM_MODULES-1:0] rx_parity_lane;
  phy_mask_t      [NUM_MODULES-1:0] rx_valid;
  phy_mask_t      [NUM_MODULES-1:0] phy_rx_elec_idle;
  phy_mask_t      [NUM_MODULES-1:0] phy_rx_low_power;
  phy_mask_t      [NUM_MODULES-1:0] rx_lanes;
  logic                             rx_idle;
  logic                             rx_gate;
  logic                             rx_wake;
  logic                             exit_comma;
  logic                             exit_framed;
  logic                             exit_marker;
  logic                             exit_offset_err;
  logic                             dll_catch_up;
  logic                             retrain_req;
  logic                             tx_idle_req;
  logic                             tx_exit_req;
  logic                             tx_hold;
  pm_tx_state_e                     tx_state;
  pm_rx_state_e                     rx_state;
  pm_exit_cause_e                   exit_cause;
  logic                             evt_entry;
  logic                             evt_exit;
  logic                             evt_refresh;
  logic                             evt_false_wake;
  logic                             evt_exit_fail;

  initial clk = 1'b0;
  always #2 clk = !clk;

  // The transmit side never enters idle here, because the partner offers no
  // support. Its rules are the same in both builds.
  hsd_pm #(
      .NUM_MODULES(NUM_MODULES)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_active             (active),
      .i_enable             (enable),
      .i_partner_support    (1'b0),
      .i_rx_framed          (1'b0),
      .i_partner_exit_blocks(pm_exit_t'(PM_EXIT_DEFAULT)),
      .i_own_exit_blocks    (own_blocks),
      .i_entry_time         (pm_time_t'(PM_ENTRY_DEFAULT)),
      .i_refresh            (pm_time_t'(PM_REFRESH_DEFAULT)),
      .i_stay               (pm_time_t'(PM_STAY_DEFAULT)),
      .i_sw_exit            (1'b0),
      .i_egr_valid          ('0),
      .i_replay_busy        (1'b0),
      .i_unacked            (1'b0),
      .i_flit_busy          (1'b0),
      .i_own_hold           (1'b0),
      .i_own_urgent         (1'b0),
      .i_partner_hold       (1'b0),
      .i_ack_owed           (1'b0),
      .i_nak_owed           (1'b0),
      .i_cred_owed          (1'b0),
      .o_tx_idle_req        (tx_idle_req),
      .i_tx_idle_start      (1'b0),
      .o_tx_exit_req        (tx_exit_req),
      .i_tx_exit_done       (1'b0),
      .o_tx_hold            (tx_hold),
      .i_rx_idle_flit       (rx_idle_flit),
      .i_rx_map             (rx_map),
      .i_rx_half            (rx_half),
      .i_rx_fec             (rx_fec),
      .i_rx_parity_lane     (rx_parity_lane),
      .i_rx_valid           (rx_valid),
      .i_phy_rx_elec_idle   (phy_rx_elec_idle),
      .o_phy_rx_low_power   (phy_rx_low_power),
      .o_rx_lanes           (rx_lanes),
      .o_rx_idle            (rx_idle),
      .o_rx_gate            (rx_gate),
      .o_rx_wake            (rx_wake),
      .i_exit_comma         (exit_comma),
      .i_exit_framed        (exit_framed),
      .i_exit_marker        (exit_marker),
      .i_exit_offset_err    (exit_offset_err),
      .o_dll_catch_up       (dll_catch_up),
      .o_retrain_req        (retrain_req),
      .o_tx_state           (tx_state),
      .o_rx_state           (rx_state),
      .o_exit_cause         (exit_cause),
      .o_evt_entry          (evt_entry),
      .o_evt_exit           (evt_exit),
      .o_evt_refresh        (evt_refresh),
      .o_evt_false_wake     (evt_false_wake),
      .o_evt_exit_fail      (evt_exit_fail)
  );

  function automatic void fail(input string text);
    error_count++;
    if (error_count <= 20) $error("cycle %0d: %s", cyc, text);
  endfunction

  always @(posedge clk) cyc <= cyc + 1;

  // ==========================================================================
  // Bonded maps
  // ==========================================================================
  // Every map is built lane by lane, and the physical lanes it places are
  // collected on the way (lane 18m + p for lane p of module m), so the
  // expected mask never comes from decoding the map ports.
  lanes_t map_mask;
  int     link_kind;

  function automatic int free_parity(input phy_mask_t used);
    int choices[3] = '{NUM_HALF_LANES, NUM_DATA_LANES, NUM_PHY_LANES - 1};
    int start;
    start = $urandom_range(2);
    for (int k = 0; k < 3; k++) if (!used[choices[(start+k)%3]]) return choices[(start+k)%3];
    return -1;
  endfunction

  // One module of the map at full width or half width
  task automatic place_module(input int module_index, input bit half, input bit fec);
    phy_mask_t used;
    int        count;
    int        bad;
    int        first;
    int        parity;
    count = half ? NUM_HALF_LANES : NUM_DATA_LANES;
    used  = '0;
    // A full map with FEC keeps lane 17 free for its parity lane
    case ($urandom_range(
        2
    ))
      0: first = 0;
      1: first = half ? NUM_HALF_LANES + 1 : (fec ? 1 : 2);
      default: first = half ? $urandom_range(NUM_HALF_LANES + 2) : 1;
    endcase
    bad = $urandom_range(NUM_PHY_LANES - 1);
    for (int i = 0; i < NUM_DATA_LANES; i++) begin
      int lane;
      if (i < count) begin
        lane = first + i;
        if (!half && first == 0 && lane >= bad) lane = lane + 1;
        rx_map[module_index][i] = lane_idx_t'(lane);
        used[lane] = 1'b1;
        map_mask[module_index*NUM_PHY_LANES+lane] = 1'b1;
      end else begin
        // Entries past the eighth of a half map are not lanes of the map
        rx_map[module_index][i] = ($urandom_range(1) == 0) ? NO_LANE :
            lane_idx_t'($urandom_range(NUM_PHY_LANES - 1));
      end
    end
    rx_parity_lane[module_index] = NO_LANE;
    if (fec) begin
      parity = free_parity(used);
      if (parity >= 0) begin
        rx_parity_lane[module_index] = lane_idx_t'(parity);
        map_mask[module_index*NUM_PHY_LANES+parity] = 1'b1;
      end
    end
  endtask

  // Kinds: 0 at 32 lanes, 1 and 2 at 16 lanes on module 0 or 1, 3 and 4 at
  // 8 lanes on module 0 or 1
  task automatic pick_map(input int kind);
    bit fec;
    fec       = ($urandom_range(1) == 1);
    link_kind = kind;
    map_mask  = '0;
    rx_fec    = fec;
    rx_half   = (kind >= 3);
    for (int m = 0; m < NUM_MODULES; m++) begin
      for (int i = 0; i < NUM_DATA_LANES; i++) rx_map[m][i] = NO_LANE;
      rx_parity_lane[m] = NO_LANE;
    end
    case (kind)
      0: begin
        place_module(0, 0, fec);
        place_module(1, 0, fec);
      end
      1: place_module(0, 0, fec);
      2: place_module(1, 0, fec);
      3: place_module(0, 1, fec);
      default: place_module(1, 1, fec);
    endcase
  endtask

  // A random lane of the map, from module 1 where the map reaches it
  function automatic int pick_lane(input lanes_t mask, input bit upper);
    int lane;
    bit found;
    found = 0;
    for (int l = NUM_PHY_LANES; l < NUM_LANES; l++) if (mask[l]) found = 1;
    do begin
      lane = (upper && found) ? $urandom_range(NUM_LANES - 1, NUM_PHY_LANES) :
          $urandom_range(NUM_LANES - 1);
    end while (!mask[lane]);
    return lane;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Runs at each rising edge on the inputs of that cycle and gives the
  // outputs seen after that edge.
  pm_rx_state_e m_rx;
  lanes_t       m_lanes;
  int           m_invalid_run;
  int           m_wake_cycles;
  lanes_t       m_seen;
  bit           m_comma;
  bit           m_failed;
  bit           m_ready;

  pm_rx_state_e e_rx_state;
  lanes_t       e_lanes;
  bit           e_wake;
  bit           e_false_wake;
  bit           e_catch_up;
  bit           e_retrain;

  int           n_entries;
  int           n_invalid_entries;
  int           n_wakes;
  int           n_false_wakes;
  int           n_catch_ups;
  int           n_fails;

  function automatic int frame_limit();
    int blocks;
    blocks = (int'(own_blocks) < PM_EXIT_MIN) ? PM_EXIT_MIN : int'(own_blocks);
    return TBLOCK_WORDS * blocks + PM_FRAME_MARGIN;
  endfunction

  task automatic model_reset();
    m_rx          = PM_RX_ACTIVE;
    m_lanes       = '0;
    m_invalid_run = 0;
    m_wake_cycles = 0;
    m_seen        = '0;
    m_comma       = 0;
    m_failed      = 0;
    e_rx_state    = PM_RX_ACTIVE;
    e_lanes       = '0;
    e_wake        = 0;
    e_false_wake  = 0;
    e_catch_up    = 0;
    e_retrain     = 0;
  endtask

  task automatic model_step();
    lanes_t       valid;
    lanes_t       idle;
    bit           none_valid;
    bit           fail_now;
    pm_rx_state_e next;

    valid         = rx_valid;
    idle          = phy_rx_elec_idle;
    none_valid    = ((valid & m_lanes) == '0);
    next          = m_rx;
    fail_now      = 0;
    e_wake        = 0;
    e_false_wake  = 0;
    e_catch_up    = 0;
    e_retrain     = 0;

    m_invalid_run = (active && m_rx == PM_RX_ACTIVE && none_valid) ? m_invalid_run + 1 : 0;

    case (m_rx)
      PM_RX_ACTIVE: begin
        if (rx_idle_flit) begin
          next = PM_RX_IDLE;
        end else if (enable && m_invalid_run >= PM_INVALID_ENTRY) begin
          next = PM_RX_IDLE;
          if (active) n_invalid_entries++;
        end
      end
      PM_RX_IDLE: begin
        if (((m_seen & m_lanes) == m_lanes) && ((~idle & m_lanes) != '0)) begin
          next   = PM_RX_WAKE;
          e_wake = 1;
        end
        m_seen = m_seen | idle;
      end
      PM_RX_WAKE: begin
        if (!m_failed && ((idle & m_lanes) == m_lanes) && !m_comma && !exit_comma) begin
          next         = PM_RX_IDLE;
          e_false_wake = 1;
        end else if (!m_failed && (exit_offset_err ||
                                   (m_wake_cycles >= frame_limit() && !exit_framed))) begin
          fail_now  = 1;
          e_retrain = 1;
        end else if (!m_failed && exit_framed) begin
          next = PM_RX_FRAME;
        end
        m_comma = m_comma || exit_comma;
        m_wake_cycles++;
      end
      PM_RX_FRAME: begin
        if (!m_failed && exit_offset_err) begin
          fail_now  = 1;
          e_retrain = 1;
        end else if (!m_failed && exit_marker) begin
          next       = PM_RX_ACTIVE;
          e_catch_up = 1;
        end
      end
      default: next = PM_RX_ACTIVE;
    endcase
    m_failed = m_failed || fail_now;

    if (!active) begin
      next         = PM_RX_ACTIVE;
      m_failed     = 0;
      e_wake       = 0;
      e_false_wake = 0;
      e_catch_up   = 0;
      e_retrain    = 0;
    end
    if (next != m_rx) begin
      m_seen        = '0;
      m_comma       = 0;
      m_wake_cycles = 0;
      if (next == PM_RX_IDLE && m_rx == PM_RX_ACTIVE) n_entries++;
    end
    if (e_wake) n_wakes++;
    if (e_false_wake) n_false_wakes++;
    if (e_catch_up) n_catch_ups++;
    if (e_retrain) n_fails++;

    m_rx       = next;
    e_rx_state = next;
    m_lanes    = map_mask;
    e_lanes    = map_mask;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      m_ready = 1;
    end else if (m_ready) begin
      model_step();
    end
  end

  // --------------------------------------------------------------------------
  // Comparison
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    if (m_ready && rst_n) begin
      `CHECK(rx_state == e_rx_state,
             ("rx state %s, expected %s", rx_state.name(), e_rx_state.name()))
      `CHECK(rx_lanes == e_lanes, ("receive lanes %09h, expected %09h", rx_lanes, e_lanes))
      `CHECK(phy_rx_low_power == {NUM_LANES{e_rx_state == PM_RX_IDLE}},
             ("RX low power %09h in %s", phy_rx_low_power, e_rx_state.name()))
      `CHECK(rx_idle == (e_rx_state != PM_RX_ACTIVE) && rx_gate == (e_rx_state == PM_RX_IDLE),
             ("rx idle %0b gate %0b in %s", rx_idle, rx_gate, e_rx_state.name()))
      `CHECK(rx_wake == e_wake, ("wake %0b, expected %0b", rx_wake, e_wake))
      `CHECK(evt_false_wake == e_false_wake,
             ("false wake %0b, expected %0b", evt_false_wake, e_false_wake))
      `CHECK(dll_catch_up == e_catch_up, ("catch-up %0b, expected %0b", dll_catch_up, e_catch_up))
      `CHECK(retrain_req == e_retrain && evt_exit_fail == e_retrain,
             ("retrain %0b exit fail %0b, expected %0b", retrain_req, evt_exit_fail, e_retrain))
      `CHECK(tx_state == PM_TX_ACTIVE && !tx_hold && !tx_idle_req && !tx_exit_req,
             ("transmit side left ACTIVE without partner support"))
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Inputs change one time unit after the rising edge.
  task automatic step(input int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic clear_pulses();
    rx_idle_flit    = 0;
    exit_comma      = 0;
    exit_framed     = 0;
    exit_marker     = 0;
    exit_offset_err = 0;
  endtask

  // Leaves IDLE by a good exit: a lane driven, a comma, the framed block and
  // the marker
  task automatic exit_to_active();
    lanes_t idle;
    idle = phy_rx_elec_idle | map_mask;
    phy_rx_elec_idle = idle;
    step(2);
    idle[pick_lane(map_mask, 1)] = 1'b0;
    phy_rx_elec_idle = idle;
    step(2);
    phy_rx_elec_idle = '0;
    rx_valid = '1;
    exit_comma = 1;
    step();
    exit_comma  = 0;
    exit_framed = 1;
    step();
    exit_framed = 0;
    step(3);
    exit_marker = 1;
    step();
    exit_marker = 0;
    step(2);
    `CHECK(rx_state == PM_RX_ACTIVE, ("exit ended in %s", rx_state.name()))
  endtask

  task automatic enter_by_flit();
    rx_idle_flit = 1;
    step();
    rx_idle_flit = 0;
    rx_valid = '0;
    step();
    `CHECK(rx_state == PM_RX_IDLE, ("IDLE flit left the receiver in %s", rx_state.name()))
  endtask

  task automatic new_map(input int kind);
    pick_map(kind);
    rx_valid         = '1;
    phy_rx_elec_idle = '0;
    step(3);
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic run_lanes();
    for (int r = 0; r < rounds; r++) begin
      new_map(r % NUM_LINKS);
      `CHECK(rx_lanes == map_mask,
             ("map kind %0d gave lanes %09h, expected %09h", link_kind, rx_lanes, map_mask))
      if (link_kind == LINK_BONDED) begin
        `CHECK(rx_lanes[0] != '0 && rx_lanes[1] != '0,
               ("32-lane map without lanes of both modules: %09h", rx_lanes))
      end
    end
  endtask

  // Case 0: every lane of the map invalid. Case 1: one map lane stays valid,
  // from module 1 where the map reaches it, else the parity lane or any.
  // Case 2: every lane outside the map stays valid.
  task automatic run_entry();
    for (int r = 0; r < rounds; r++) begin
      int     kind;
      int     keep;
      lanes_t valid;
      kind = r % 3;
      new_map($urandom_range(NUM_LINKS - 1));
      valid = '0;
      case (kind)
        1: begin
          keep = pick_lane(map_mask, 1);
          if (rx_fec && $urandom_range(1) == 1) begin
            for (int m = NUM_MODULES - 1; m >= 0; m--) begin
              if (rx_parity_lane[m] != NO_LANE) keep = m * NUM_PHY_LANES + int'(rx_parity_lane[m]);
            end
          end
          valid[keep] = 1'b1;
        end
        2: valid = ~map_mask;
        default: valid = '0;
      endcase
      rx_valid = valid;
      step(PM_INVALID_ENTRY + 4);
      if (kind == 1) begin
        `CHECK(rx_state == PM_RX_ACTIVE,
               ("entry with map lane %0d valid, map kind %0d", keep, link_kind))
        rx_valid = '0;
        step(PM_INVALID_ENTRY + 2);
      end
      `CHECK(rx_state == PM_RX_IDLE,
             ("no entry with the map lanes invalid, case %0d map kind %0d", kind, link_kind))
      `CHECK(phy_rx_low_power == '1, ("RX low power %09h in IDLE", phy_rx_low_power))
      phy_rx_elec_idle = '1;
      step(2);
      exit_to_active();
    end
  endtask

  // A late lane of the map keeps electrical idle low while the others rise
  // and one of them falls again: no wake. Once the late lane has risen too,
  // one lane falling wakes the receiver, and all lanes of the map idle again
  // before a comma is a false wake.
  task automatic run_wake();
    for (int r = 0; r < rounds; r++) begin
      int     late;
      int     other;
      lanes_t idle;
      new_map($urandom_range(NUM_LINKS - 1));
      enter_by_flit();
      late = pick_lane(map_mask, 1);
      if (rx_fec && $urandom_range(1) == 1) begin
        for (int m = 0; m < NUM_MODULES; m++) begin
          if (rx_parity_lane[m] != NO_LANE) late = m * NUM_PHY_LANES + int'(rx_parity_lane[m]);
        end
      end
      idle = map_mask | lanes_t'({$urandom, $urandom});
      idle[late] = 1'b0;
      phy_rx_elec_idle = idle;
      step(3);
      do other = pick_lane(map_mask, $urandom_range(1)); while (other == late);
      idle[other] = 1'b0;
      phy_rx_elec_idle = idle;
      step(3);
      `CHECK(rx_state == PM_RX_IDLE && n_wakes == r * 2,
             ("wake before lane %0d showed electrical idle, map kind %0d", late, link_kind))

      idle[other] = 1'b1;
      idle[late] = 1'b1;
      phy_rx_elec_idle = idle;
      step(2);
      other = pick_lane(map_mask, 1);
      idle[other] = 1'b0;
      phy_rx_elec_idle = idle;
      step(2);
      `CHECK(rx_state == PM_RX_WAKE && n_wakes == r * 2 + 1,
             ("no wake on lane %0d, map kind %0d", other, link_kind))

      idle[other] = 1'b1;
      phy_rx_elec_idle = idle;
      step(2);
      `CHECK(rx_state == PM_RX_IDLE && n_false_wakes == r + 1,
             ("no false wake with every map lane idle, map kind %0d", link_kind))
      exit_to_active();
    end
  endtask

  // Random lanes, pulses and maps, with a new map now and then
  task automatic run_random();
    lanes_t valid;
    lanes_t idle;
    for (int k = 0; k < cycles; k++) begin
      if (k % 400 == 0) pick_map($urandom_range(NUM_LINKS - 1));
      clear_pulses();
      valid = '1;
      idle  = '0;
      case (rx_state)
        PM_RX_ACTIVE: begin
          if ($urandom_range(99) < 70) valid = lanes_t'({$urandom, $urandom}) & ~map_mask;
          if ($urandom_range(99) < 3) valid[pick_lane(map_mask, 1)] = 1'b1;
          rx_idle_flit = ($urandom_range(199) == 0);
        end
        PM_RX_IDLE: begin
          valid = '0;
          idle  = ($urandom_range(9) < 8) ? '1 : lanes_t'({$urandom, $urandom});
          if ($urandom_range(7) == 0) idle[pick_lane(map_mask, 1)] = 1'b0;
        end
        PM_RX_WAKE: begin
          idle = ($urandom_range(3) == 0) ? '1 : lanes_t'({$urandom, $urandom});
          exit_comma = ($urandom_range(9) == 0);
          exit_framed = ($urandom_range(14) == 0);
          exit_offset_err = ($urandom_range(199) == 0);
        end
        default: begin
          exit_marker = ($urandom_range(4) == 0);
          exit_offset_err = ($urandom_range(199) == 0);
        end
      endcase
      rx_valid         = valid;
      phy_rx_elec_idle = idle;
      active           = !(retrain_req || ($urandom_range(4999) == 0));
      step();
    end
    active = 1;
    step(2);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 300;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;

    cyc        = 0;
    m_ready    = 0;
    rst_n      = 0;
    active     = 0;
    enable     = 1;
    own_blocks = pm_exit_t'(PM_EXIT_DEFAULT);
    clear_pulses();
    pick_map(LINK_BONDED);
    rx_valid         = '1;
    phy_rx_elec_idle = '0;

    step(4);
    rst_n = 1;
    step(2);
    active = 1;
    step(2);

    case (scenario)
      "lanes":  run_lanes();
      "entry":  run_entry();
      "wake":   run_wake();
      "random": run_random();
      default:  fail($sformatf("unknown scenario %s", scenario));
    endcase
    step(3);

    if (scenario == "random") begin
      `CHECK(
          n_invalid_entries > 0 && n_wakes > 0 && n_false_wakes > 0 && n_catch_ups > 0 && n_fails > 0,
          ("random run missed an event: invalid entries %0d wakes %0d false wakes %0d catch-ups %0d fails %0d", n_invalid_entries, n_wakes, n_false_wakes, n_catch_ups, n_fails))
    end

    $display(
        "RESULT entries=%0d invalid_entries=%0d wakes=%0d false_wakes=%0d catch_ups=%0d fails=%0d checks=%0d",
        n_entries, n_invalid_entries, n_wakes, n_false_wakes, n_catch_ups, n_fails, check_count);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", error_count);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
