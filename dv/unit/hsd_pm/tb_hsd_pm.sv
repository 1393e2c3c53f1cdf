// ============================================================================
// tb_hsd_pm.sv : idle state machines against a cycle model
// ============================================================================

`define CHECK(cond, text) \
  begin \
    check_count++; \
    if (!(cond)) fail($sformatf text); \
  end

module tb_hsd_pm;
  import hsd_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int WATCHDOG = 3_000_000;
  localparam int HOLD = PM_MIN_HOLD;
  localparam int NUM_CAUSES = 7;
  localparam lane_idx_t NO_LANE = '1;

  // Refresh cap
  localparam int REFRESH_BUDGET = 7_824;
  localparam int REFRESH_FLOOR = 3_072;
  localparam int BLOCK_COST = 16;

  int unsigned                        error_count;
  int unsigned                        check_count;
  longint                             cyc;
  string                              scenario;
  int                                 cycles;
  int                                 cause_rate;
  int                                 idle_rate;
  int                                 framed_wait;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic                               clk;
  logic                               rst_n;
  logic                               active;
  logic                               enable;
  logic                               partner_support;
  logic                               rx_framed;
  pm_exit_t                           partner_blocks;
  pm_exit_t                           own_blocks;
  pm_time_t                           entry_time;
  pm_time_t                           refresh;
  pm_time_t                           stay;
  logic                               sw_exit;
  logic           [NUM_PROTOCOLS-1:0] egr_valid;
  logic                               replay_busy;
  logic                               unacked;
  logic                               flit_busy;
  logic                               own_hold;
  logic                               own_urgent;
  int                                 urgent_seed = 1;
  int                                 urgent_plan;
  logic                               partner_hold;
  logic                               ack_owed;
  logic                               nak_owed;
  logic                               cred_owed;
  logic                               tx_idle_req;
  logic                               tx_idle_start;
  logic                               tx_exit_req;
  logic                               tx_exit_done;
  logic                               tx_hold;
  logic                               rx_idle_flit;
  lane_map_t                          rx_map;
  logic                               rx_half;
  logic                               rx_fec = 1'b0;
  lane_idx_t                          rx_parity_lane = NO_LANE;
  int                                 fec_seed = 1;
  phy_mask_t                          rx_valid;
  phy_mask_t                          phy_rx_elec_idle;
  phy_mask_t                          phy_rx_low_power;
  phy_mask_t                          rx_lanes;
  logic                               rx_idle;
  logic                               rx_gate;
  logic                               rx_wake;
  logic                               exit_comma;
  logic                               exit_framed;
  logic                               exit_marker;
  logic                               exit_offset_err;
  logic                               dll_catch_up;
  logic                               retrain_req;
  pm_tx_state_e                       tx_state;
  pm_rx_state_e                       rx_state;
  pm_exit_cause_e                     exit_cause;
  logic                               evt_entry;
  logic                               evt_exit;
  logic                               evt_refresh;
  logic                               evt_false_wake;
  logic                               evt_exit_fail;

  initial clk = 1'b0;
  always #1 clk = !clk;

  hsd_pm u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_active             (active),
      .i_enable             (enable),
      .i_partner_support    (partner_support),
      .i_rx_framed          (rx_framed),
      .i_partner_exit_blocks(partner_blocks),
      .i_own_exit_blocks    (own_blocks),
      .i_entry_time         (entry_time),
      .i_refresh            (refresh),
      .i_stay               (stay),
      .i_sw_exit            (sw_exit),
      .i_egr_valid          (egr_valid),
      .i_replay_busy        (replay_busy),
      .i_unacked            (unacked),
      .i_flit_busy          (flit_busy),
      .i_own_hold           (own_hold),
      .i_own_urgent         (own_urgent),
      .i_partner_hold       (partner_hold),
      .i_ack_owed           (ack_owed),
      .i_nak_owed           (nak_owed),
      .i_cred_owed          (cred_owed),
      .o_tx_idle_req        (tx_idle_req),
      .i_tx_idle_start      (tx_idle_start),
      .o_tx_exit_req        (tx_exit_req),
      .i_tx_exit_done       (tx_exit_done),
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
  // Reference model
  // ==========================================================================
  // Runs at each rising edge on the inputs of that cycle and gives the
  // outputs of the next one. A cycle number names the rising edge that
  // closes it, so an output registered from cycle n is seen in cycle n + 1.

  // Transmit side
  pm_tx_state_e   m_tx;
  longint         m_tx_first;
  int             m_quiet_run;
  int             m_entry_limit;
  bit             m_sw_owed;
  int             m_budget;
  int             m_cap;
  int             m_framed_held;

  // Receive side
  pm_rx_state_e   m_rx;
  longint         m_rx_first;
  phy_mask_t      m_lanes;
  int             m_invalid_run;
  phy_mask_t      m_seen;
  bit             m_comma;
  bit             m_failed;
  bit             m_ready;

  // Expected outputs
  pm_tx_state_e   e_tx_state;
  pm_rx_state_e   e_rx_state;
  bit             e_idle_req;
  bit             e_exit_req;
  bit             e_hold;
  pm_exit_cause_e e_cause;
  bit             e_refresh;
  phy_mask_t      e_lanes;
  bit             e_low_power;
  bit             e_rx_idle;
  bit             e_gate;
  bit             e_wake;
  bit             e_catch_up;
  bit             e_retrain;
  bit             e_false_wake;

  // Physical lanes that carry a logical lane of the map
  function automatic phy_mask_t map_lanes(input lane_map_t map, input logic half);
    phy_mask_t mask;
    int        used;
    mask = '0;
    used = half ? NUM_HALF_LANES : NUM_DATA_LANES;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      for (int i = 0; i < used; i++) if (int'(map[i]) == p) mask[p] = 1'b1;
    end
    if (rx_fec) mask[rx_parity_lane] = 1'b1;
    return mask;
  endfunction

  function automatic int frame_limit(input pm_exit_t blocks);
    int b;
    b = (int'(blocks) < PM_EXIT_MIN) ? PM_EXIT_MIN : int'(blocks);
    return TBLOCK_WORDS * b + PM_FRAME_MARGIN;
  endfunction

  // Budget loaded at the first flit after an exit, with the exit length
  // raised to the shortest one as the exit does
  function automatic int budget_load(input pm_exit_t blocks);
    int b;
    b = (int'(blocks) < PM_EXIT_MIN) ? PM_EXIT_MIN : int'(blocks);
    return REFRESH_BUDGET - BLOCK_COST * b;
  endfunction

  // Cap latched at the entry decision from the budget of that cycle
  function automatic int refresh_cap(input int budget);
    return (budget >= REFRESH_FLOOR) ? budget : REFRESH_FLOOR;
  endfunction

  // Refresh interval of an idle period: REFRESH as it reads now, at most the cap
  function automatic int refresh_interval(input int cap, input int value);
    return (value < cap) ? value : cap;
  endfunction

  task automatic model_reset();
    m_tx          = PM_TX_ACTIVE;
    m_tx_first    = cyc;
    m_quiet_run   = 0;
    m_entry_limit = PM_ENTRY_DEFAULT;
    m_sw_owed     = 0;
    m_budget      = 0;
    m_cap         = REFRESH_FLOOR;
    m_rx          = PM_RX_ACTIVE;
    m_rx_first    = cyc;
    m_invalid_run = 0;
    m_seen        = '0;
    m_comma       = 0;
    m_failed      = 0;
    e_tx_state    = PM_TX_ACTIVE;
    e_rx_state    = PM_RX_ACTIVE;
    e_idle_req    = 0;
    e_exit_req    = 0;
    e_hold        = 0;
    e_cause       = PX_NONE;
    e_refresh     = 0;
    m_lanes       = '0;
    e_lanes       = '0;
    e_low_power   = 0;
    e_rx_idle     = 0;
    e_gate        = 0;
    e_wake        = 0;
    e_catch_up    = 0;
    e_retrain     = 0;
    e_false_wake  = 0;
  endtask

  task automatic model_tx(input longint n);
    bit                 quiet;
    bit                 counting;
    bit                 decide;
    bit                 leave;
    bit           [7:0] causes;
    int                 in_state;
    pm_tx_state_e       next;

    quiet = (egr_valid == '0) && !replay_busy && !unacked && !flit_busy && !ack_owed &&
            !nak_owed && !cred_owed && !sw_exit && !m_sw_owed && !own_hold && !partner_hold;
    counting = active && quiet && (m_tx == PM_TX_ACTIVE || m_tx == PM_TX_STAY);
    m_quiet_run = counting ? m_quiet_run + 1 : 0;
    decide = active && (m_tx == PM_TX_ACTIVE) && enable && partner_support && rx_framed &&
             (entry_time != 0) && counting &&
             (m_quiet_run >= m_entry_limit);

    // Cycles in which only the framing holds the decision back
    if (active && (m_tx == PM_TX_ACTIVE) && enable && partner_support && !rx_framed &&
        (entry_time != 0) && counting && (m_quiet_run >= m_entry_limit))
      m_framed_held++;

    // Shorter entry times are raised to PM_MIN_QUIET, one cycle after a change
    m_entry_limit = (int'(entry_time) < PM_MIN_QUIET) ? PM_MIN_QUIET : int'(entry_time);

    // The cap is latched at the entry decision and REFRESH read live
    if (decide) m_cap = refresh_cap(m_budget);

    // Causes by number, present in this cycle
    in_state = int'(n - m_tx_first) + 1;
    causes = '0;
    causes[PX_CHUNK] = (egr_valid != '0);
    causes[PX_REPLAY] = replay_busy;
    causes[PX_ACK_NAK] = ack_owed || nak_owed;
    causes[PX_CREDIT] = cred_owed;
    causes[PX_REFRESH] = (in_state - 1 >= refresh_interval(m_cap, int'(refresh)));
    causes[PX_SOFTWARE] = sw_exit || m_sw_owed;
    causes[PX_HOLD] = own_urgent || partner_hold;
    leave = active && (m_tx == PM_TX_IDLE) && (in_state >= HOLD) && (causes != '0);

    e_idle_req = decide;
    e_exit_req = leave;
    e_refresh = leave && (causes == 8'(1 << PX_REFRESH));
    if (leave) begin
      for (int c = NUM_CAUSES; c >= 1; c--) if (causes[c]) e_cause = pm_exit_cause_e'(c);
    end

    if (m_tx == PM_TX_ENTRY || m_tx == PM_TX_IDLE) m_sw_owed = m_sw_owed || sw_exit;
    if (leave || !active) m_sw_owed = 0;

    next = m_tx;
    case (m_tx)
      PM_TX_ACTIVE: if (decide) next = PM_TX_ENTRY;
      PM_TX_ENTRY:  if (tx_idle_start) next = PM_TX_IDLE;
      PM_TX_IDLE:   if (leave) next = PM_TX_EXIT;
      PM_TX_EXIT:   if (tx_exit_done) next = (stay == 0) ? PM_TX_ACTIVE : PM_TX_STAY;
      PM_TX_STAY:   if (in_state >= int'(stay)) next = PM_TX_ACTIVE;
      default:      next = PM_TX_ACTIVE;
    endcase
    if (!active) next = PM_TX_ACTIVE;

    // Budget count: loaded when the first flit after an exit starts, then
    // down by one per cycle to 0, and 0 after a cycle outside the active state
    if (!active) m_budget = 0;
    else if (m_tx == PM_TX_EXIT && tx_exit_done) m_budget = budget_load(partner_blocks);
    else if (m_budget > 0) m_budget--;

    if (next != m_tx) m_tx_first = n + 1;
    m_tx = next;
    e_tx_state = next;
    e_hold = (next == PM_TX_ENTRY) || (next == PM_TX_IDLE) || (next == PM_TX_EXIT);
  endtask

  task automatic model_rx(input longint n);
    bit           none_valid;
    bit           all_seen;
    bit           fail_now;
    bit           false_now;
    pm_rx_state_e next;

    none_valid = ((rx_valid & m_lanes) == '0);
    m_invalid_run = (active && m_rx == PM_RX_ACTIVE && none_valid) ? m_invalid_run + 1 : 0;
    all_seen = ((m_seen & m_lanes) == m_lanes);

    next = m_rx;
    e_wake = 0;
    e_catch_up = 0;
    e_retrain = 0;
    e_false_wake = 0;
    fail_now = 0;
    case (m_rx)
      PM_RX_ACTIVE: begin
        if (rx_idle_flit || (enable && m_invalid_run >= PM_INVALID_ENTRY)) next = PM_RX_IDLE;
      end
      PM_RX_IDLE: begin
        if (all_seen && ((~phy_rx_elec_idle & m_lanes) != '0)) begin
          next   = PM_RX_WAKE;
          e_wake = 1;
        end
        m_seen = m_seen | phy_rx_elec_idle;
      end
      PM_RX_WAKE: begin
        false_now = !m_failed && ((phy_rx_elec_idle & m_lanes) == m_lanes) && !m_comma &&
                    !exit_comma;
        fail_now = !m_failed && !false_now &&
                   (exit_offset_err ||
                    (int'(n - m_rx_first) >= frame_limit(own_blocks) && !exit_framed));
        if (false_now) begin
          next         = PM_RX_IDLE;
          e_false_wake = 1;
        end else if (fail_now) begin
          e_retrain = 1;
        end else if (!m_failed && exit_framed) begin
          next = PM_RX_FRAME;
        end
        m_comma = m_comma || exit_comma;
      end
      PM_RX_FRAME: begin
        fail_now = !m_failed && exit_offset_err;
        if (fail_now) begin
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
      e_catch_up   = 0;
      e_retrain    = 0;
      e_false_wake = 0;
    end
    if (next != m_rx) begin
      m_rx_first = n + 1;
      m_seen     = '0;
      m_comma    = 0;
    end
    m_rx        = next;
    e_rx_state  = next;
    e_low_power = (next == PM_RX_IDLE);
    e_gate      = (next == PM_RX_IDLE);
    e_rx_idle   = (next != PM_RX_ACTIVE);
    m_lanes     = map_lanes(rx_map, rx_half);
    e_lanes     = m_lanes;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      m_ready = 1;
    end else if (m_ready) begin
      model_tx(cyc + 1);
      model_rx(cyc + 1);
    end
  end

  // --------------------------------------------------------------------------
  // Comparison
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    if (m_ready) begin
      `CHECK(tx_state == e_tx_state,
             ("tx state %s, expected %s", tx_state.name(), e_tx_state.name()))
      `CHECK(rx_state == e_rx_state,
             ("rx state %s, expected %s", rx_state.name(), e_rx_state.name()))
      `CHECK(
          tx_idle_req == e_idle_req && evt_entry == e_idle_req,
          ("idle request %0b, entry event %0b, expected %0b", tx_idle_req, evt_entry, e_idle_req))
      `CHECK(tx_exit_req == e_exit_req && evt_exit == e_exit_req,
             ("exit request %0b, exit event %0b, expected %0b", tx_exit_req, evt_exit, e_exit_req))
      `CHECK(tx_hold == e_hold, ("hold %0b, expected %0b", tx_hold, e_hold))
      `CHECK(exit_cause == e_cause,
             ("exit cause %s, expected %s", exit_cause.name(), e_cause.name()))
      `CHECK(evt_refresh == e_refresh, ("refresh event %0b, expected %0b", evt_refresh, e_refresh))
      `CHECK(rx_lanes == e_lanes, ("receive lanes %05h, expected %05h", rx_lanes, e_lanes))
      `CHECK(phy_rx_low_power == {NUM_PHY_LANES{e_low_power}},
             ("RX low power %05h, expected %0b on every lane", phy_rx_low_power, e_low_power))
      `CHECK(rx_idle == e_rx_idle && rx_gate == e_gate,
             ("rx idle %0b gate %0b, expected %0b %0b", rx_idle, rx_gate, e_rx_idle, e_gate))
      `CHECK(rx_wake == e_wake, ("wake %0b, expected %0b", rx_wake, e_wake))
      `CHECK(dll_catch_up == e_catch_up, ("catch-up %0b, expected %0b", dll_catch_up, e_catch_up))
      `CHECK(retrain_req == e_retrain && evt_exit_fail == e_retrain,
             ("retrain %0b, exit fail %0b, expected %0b", retrain_req, evt_exit_fail, e_retrain))
      `CHECK(evt_false_wake == e_false_wake,
             ("false wake %0b, expected %0b", evt_false_wake, e_false_wake))
    end
  end

  // ==========================================================================
  // Transmitter stand-in
  // ==========================================================================
  // Starts electrical idle idle_delay cycles after the entry request, and
  // reports the first flit after the exit blocks, the marker and a wait for
  // the flit boundary. Its lanes are idle from the idle start to the cycle
  // in which it sees the exit request or the link leaving the active state.
  // It samples at the rising edge and drives its pulses for the next cycle,
  // as a register of hsd_tx would.
  int     idle_delay;
  int     flit_wait;
  longint start_due;
  longint done_due;
  bit     lanes_idle;
  bit     lanes_idle_last;
  bit     exit_seen_last;
  bit     active_last;
  longint lanes_idle_from;
  int     short_holds;

  // Event counts and times (cycle in which the output is seen)
  int     n_entries;
  int     n_exits          [NUM_CAUSES+1];
  int     n_refresh;
  int     n_false_wakes;
  int     n_fails;
  int     n_catch_ups;
  int     n_wakes;
  int     n_tx_idle_cycles;
  longint t_idle_req;
  longint t_exit_req;
  longint t_wake;
  longint t_retrain;
  longint t_idle_start;
  longint t_exit_done;

  always @(posedge clk) begin
    longint now;
    now = cyc + 1;
    if (tx_idle_req) start_due = now + idle_delay;
    if (tx_exit_req) done_due = now + TBLOCK_WORDS * int'(partner_blocks) + 2 + flit_wait;
    if (!active) begin
      start_due = -1;
      done_due  = -1;
    end

    // Lanes of the stand-in
    lanes_idle = tx_idle_start || (lanes_idle_last && !exit_seen_last && active_last);
    if (lanes_idle && !lanes_idle_last) lanes_idle_from = now;
    if (!lanes_idle && lanes_idle_last && active_last && now - lanes_idle_from < HOLD)
      short_holds++;
    lanes_idle_last = lanes_idle;
    exit_seen_last  = tx_exit_req;
    active_last     = active;
    tx_idle_start <= (now + 1 == start_due);
    tx_exit_done  <= (now + 1 == done_due);
  end

  // Event counts and times, taken before the stimulus moves on
  event monitored;

  always @(negedge clk) begin
    longint now;
    now = cyc + 1;
    if (m_ready) begin
      if (tx_idle_req) begin
        n_entries++;
        t_idle_req = now;
      end
      if (tx_exit_req) begin
        n_exits[exit_cause]++;
        t_exit_req = now;
      end
      if (evt_refresh) n_refresh++;
      if (evt_false_wake) n_false_wakes++;
      if (retrain_req) begin
        n_fails++;
        t_retrain = now;
      end
      if (dll_catch_up) n_catch_ups++;
      if (rx_wake) begin
        n_wakes++;
        t_wake = now;
      end
      if (lanes_idle_last) n_tx_idle_cycles++;
      if (tx_idle_start) t_idle_start = now;
      if (tx_exit_done) t_exit_done = now;
    end
    ->monitored;
  end

  // ==========================================================================
  // Refresh interval monitor
  // ==========================================================================
  // Takes the budget at each entry decision from the time and exit length of
  // the last exit done and the last cycle outside the active state or in
  // reset. IDLE must end in the first cycle in which the refresh is due, and
  // an exit by the refresh alone must fall in such a cycle. Runs at each
  // rising edge on the values of the cycle that it closes.
  longint       r_done_at;
  longint       r_low_at;
  int           r_load;
  pm_tx_state_e r_state_last;
  longint       r_idle_first;
  int           r_budget;
  int           r_cap;
  bit           r_due;
  int           r_due_interval;
  int           r_due_refresh;
  int           n_refresh_full;
  int           n_refresh_capped;

  always @(posedge clk) begin
    longint n;
    longint since;
    int     in_idle;
    n = cyc + 1;
    if (m_ready && rst_n) begin
      // A cycle in which the refresh was due ends IDLE
      if (r_due) begin
        `CHECK(
            tx_exit_req,
            ("refresh due after %0d IDLE cycles, interval %0d, and no exit", n - 1 - r_idle_first, r_due_interval))
      end
      if (tx_exit_req && evt_refresh) begin
        `CHECK(
            r_due,
            ("exit by the refresh alone after %0d IDLE cycles, before its interval", n - 1 - r_idle_first))
        if (r_due && r_due_refresh <= r_cap && r_due_interval > REFRESH_FLOOR) n_refresh_full++;
        if (r_due && r_due_refresh > r_cap) n_refresh_capped++;
      end

      // Entry decision in the cycle before, the budget loaded in the cycle
      // after the exit done
      if (tx_idle_req) begin
        since = n - 1 - r_done_at - 1;
        if (r_done_at < 0 || r_low_at >= r_done_at || since >= r_load) r_budget = 0;
        else r_budget = r_load - int'(since);
        r_cap = refresh_cap(r_budget);
      end

      r_due = 0;
      if (tx_state == PM_TX_IDLE) begin
        if (r_state_last != PM_TX_IDLE) r_idle_first = n;
        in_idle        = int'(n - r_idle_first);
        r_due_refresh  = int'(refresh);
        r_due_interval = refresh_interval(r_cap, r_due_refresh);
        r_due          = active && (in_idle >= HOLD - 1) && (in_idle >= r_due_interval);
      end
    end
    if (!rst_n || !active) r_low_at = n;
    if (tx_exit_done && tx_state == PM_TX_EXIT) begin
      r_done_at = n;
      r_load    = REFRESH_BUDGET - BLOCK_COST * ((int'(partner_blocks) < PM_EXIT_MIN) ?
                                                 PM_EXIT_MIN : int'(partner_blocks));
    end
    r_state_last = tx_state;
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  // Inputs change after a falling edge and hold for the next cycle.
  task automatic step(input int n = 1);
    repeat (n) @(monitored);
  endtask

  function automatic longint now_cycle();
    return cyc + 1;
  endfunction

  task automatic quiet_all();
    egr_valid    = '0;
    replay_busy  = 0;
    unacked      = 0;
    flit_busy    = 0;
    own_hold     = 0;
    own_urgent   = 0;
    partner_hold = 0;
    ack_owed     = 0;
    nak_owed     = 0;
    cred_owed    = 0;
    sw_exit      = 0;
  endtask

  // Sets or clears one cause of the exit table (1 to 7, an urgent own HOLD
  // for 7), with 8 for the NAK half of ACK_NAK and 9 for the partner's HOLD;
  // software is a pulse
  localparam int NAK_CAUSE = 8;
  localparam int PARTNER_CAUSE = 9;
  localparam int NUM_KINDS = 9;

  task automatic set_cause(input int c, input bit on);
    case (c)
      PX_CHUNK:      egr_valid[$urandom_range(NUM_PROTOCOLS-1)] = on;
      PX_REPLAY:     replay_busy = on;
      PX_ACK_NAK:    ack_owed = on;
      PX_CREDIT:     cred_owed = on;
      PX_SOFTWARE:   sw_exit = on;
      PX_HOLD: begin
        own_hold   = on;
        own_urgent = on;
      end
      NAK_CAUSE:     nak_owed = on;
      PARTNER_CAUSE: partner_hold = on;
      default:       ;
    endcase
    if (c == PX_CHUNK && !on) egr_valid = '0;
  endtask

  function automatic pm_exit_cause_e cause_of(input int c);
    if (c == NAK_CAUSE) return PX_ACK_NAK;
    if (c == PARTNER_CAUSE) return PX_HOLD;
    return pm_exit_cause_e'(c);
  endfunction

  function automatic lane_map_t straight_map();
    lane_map_t map;
    for (int i = 0; i < NUM_DATA_LANES; i++) map[i] = lane_idx_t'(i);
    return map;
  endfunction

  // Full or half map around a bad lane, as the lane map builds them
  function automatic lane_map_t pick_map(input int kind, output logic half);
    lane_map_t map;
    int        bad;
    half = 0;
    for (int i = 0; i < NUM_DATA_LANES; i++) map[i] = NO_LANE;
    case (kind)
      0: for (int i = 0; i < NUM_DATA_LANES; i++) map[i] = lane_idx_t'(i + 2);
      1: begin
        bad = $urandom_range(NUM_PHY_LANES - 1);
        for (int i = 0; i < NUM_DATA_LANES; i++) map[i] = lane_idx_t'((i < bad) ? i : i + 1);
      end
      2: begin
        half = 1;
        for (int i = 0; i < NUM_HALF_LANES; i++) map[i] = lane_idx_t'(i);
      end
      3: begin
        half = 1;
        for (int i = 0; i < NUM_HALF_LANES; i++) map[i] = lane_idx_t'(i + NUM_HALF_LANES + 1);
      end
      4: begin
        half = 1;
        for (int i = 0; i < NUM_DATA_LANES; i++) map[i] = lane_idx_t'(i);
      end
      default: map = straight_map();
    endcase

    // Half of the maps carry FEC, with the parity lane on a lane outside
    // them. The choice draws from a seed of its own, so the other draws of a
    // test stay as they were before FEC.
    rx_fec         = 1'b0;
    rx_parity_lane = NO_LANE;
    if ($random(fec_seed) & 1) begin
      phy_mask_t used;
      int        free;
      used = '0;
      for (int i = 0; i < (half ? NUM_HALF_LANES : NUM_DATA_LANES); i++) begin
        if (map[i] != NO_LANE) used[map[i]] = 1'b1;
      end
      free = int'({$random(fec_seed)} % NUM_PHY_LANES);
      for (int n = 0; n < NUM_PHY_LANES && used[free]; n++) free = (free + 1) % NUM_PHY_LANES;
      if (!used[free]) begin
        rx_fec         = 1'b1;
        rx_parity_lane = lane_idx_t'(free);
      end
    end
    return map;
  endfunction

  task automatic link_down(input int n);
    active = 0;
    step(n);
    active = 1;
  endtask

  // Waits up to limit cycles for a state of the transmit or receive machine
  function automatic int state_of(input bit receive);
    return receive ? int'(rx_state) : int'(tx_state);
  endfunction

  function automatic string state_name(input bit receive, input int value);
    pm_tx_state_e tx_value;
    pm_rx_state_e rx_value;
    tx_value = pm_tx_state_e'(value);
    rx_value = pm_rx_state_e'(value);
    if (receive) return {"rx state ", rx_value.name()};
    return {"tx state ", tx_value.name()};
  endfunction

  task automatic wait_state(input bit receive, input int target, input int limit,
                            input string what);
    int    k;
    int    now;
    string seen;
    string wanted;
    k   = 0;
    now = state_of(receive);
    while (now != target && k < limit) begin
      step();
      k++;
      now = state_of(receive);
    end
    seen   = state_name(receive, now);
    wanted = state_name(receive, target);
    `CHECK(now == target, ("%s: %s after %0d cycles, waiting for %s", what, seen, limit, wanted))
  endtask

  task automatic wait_tx_state(input pm_tx_state_e s, input int limit, input string what);
    wait_state(1'b0, int'(s), limit, what);
  endtask

  task automatic wait_rx_state(input pm_rx_state_e s, input int limit, input string what);
    wait_state(1'b1, int'(s), limit, what);
  endtask

  // Runs the transmitter into IDLE from a quiet link; returns the first
  // IDLE cycle
  task automatic tx_enter(output longint first_idle);
    quiet_all();
    wait_tx_state(PM_TX_IDLE, int'(entry_time) + int'(stay) + idle_delay + 200, "entry");
    first_idle = t_idle_start + 1;
  endtask

  // Exit by software and back to ACTIVE
  task automatic tx_leave();
    if (tx_state == PM_TX_IDLE || tx_state == PM_TX_ENTRY) begin
      sw_exit = 1;
      step();
      sw_exit = 0;
    end
    quiet_all();
    unacked = 1;
    wait_tx_state(PM_TX_ACTIVE, HOLD + int'(stay) + 16 * 16 + 100, "return");
    step();
    unacked = 0;
  endtask

  // Receiver into IDLE by an IDLE flit, with electrical idle on every lane
  task automatic rx_enter();
    rx_idle_flit = 1;
    step();
    rx_idle_flit = 0;
    rx_valid = '0;
    step(6);
    phy_rx_elec_idle = '1;
    `CHECK(rx_state == PM_RX_IDLE, ("receiver not in IDLE after an IDLE flit"))
    step(4);
  endtask

  // Partner exit seen by the receiver, until WAKE
  task automatic rx_wake_up();
    phy_rx_elec_idle = '0;
    wait_rx_state(PM_RX_WAKE, 4, "wake");
    rx_valid = '1;
  endtask

  task automatic rx_frame(input int blocks_before);
    step(16 * blocks_before);
    exit_comma  = 1;
    exit_framed = 1;
    step();
    exit_comma  = 0;
    exit_framed = 0;
    step(16);
    exit_marker = 1;
    step();
    exit_marker = 0;
  endtask

  // ==========================================================================
  // Directed scenarios
  // ==========================================================================

  // Every entry condition held off in turn, then released at a known cycle
  task automatic run_entry_conditions();
    longint start;
    longint expect_at;
    entry_time = 40;
    stay       = 0;
    for (int cond = 0; cond < 19; cond++) begin
      quiet_all();
      unacked = 1;
      step(3);
      unacked = 0;
      start   = now_cycle();
      case (cond)
        0, 1, 2: egr_valid[cond] = 1;
        3:       replay_busy = 1;
        4:       unacked = 1;
        5:       ack_owed = 1;
        6:       nak_owed = 1;
        7:       cred_owed = 1;
        9:       enable = 0;
        10:      partner_support = 0;
        11:      entry_time = 0;
        12:      active = 0;
        14:      entry_time = 1;  // raised to PM_MIN_QUIET
        16:      flit_busy = 1;
        17:      own_hold = 1;
        18:      partner_hold = 1;
        default: ;
      endcase
      n_entries = 0;
      if (cond < 13 || cond >= 16) begin
        // Software requests every 20 cycles, the last in the final cycle
        for (int k = 0; k < 150; k++) begin
          if (cond == 8) sw_exit = (k % 20 == 0) || (k == 149);
          `CHECK(!tx_idle_req, ("condition %0d held, entry made", cond))
          step();
        end
        `CHECK(n_entries == 0 && tx_state == PM_TX_ACTIVE,
               ("condition %0d held, %0d entries", cond, n_entries))

        // The quiet run starts at the release, except where the condition
        // did not break it
        start = now_cycle();
        quiet_all();
        case (cond)
          9: enable = 1;
          10: partner_support = 1;
          11: entry_time = 40;
          12: active = 1;
          default: ;
        endcase
        expect_at = (cond inside {9, 10, 11}) ? start + 1 : start + 40;
      end else begin
        // A cause in the cycle before the decision restarts the count
        if (cond == 13) begin
          step(38);
          cred_owed = 1;
          step();
          cred_owed = 0;
        end
        expect_at = (cond == 13) ? start + 79 : (cond == 14) ? start + PM_MIN_QUIET : start + 40;
      end
      wait_tx_state(PM_TX_ENTRY, 100, "entry after release");
      `CHECK(n_entries == 1 && t_idle_req == expect_at,
             ("condition %0d: %0d entries, request in cycle %0d, expected %0d", cond, n_entries,
              t_idle_req, expect_at))
      tx_leave();
      entry_time = 40;
    end
  endtask

  // No entry decision before the receiver has framed the partner's flits.
  // The framing is cleared with the link and rises a number of cycles after
  // the link returns, before, at and after the end of the entry time. The
  // entry count runs meanwhile, so the decision comes in the later of the
  // cycle that ends the entry time and the first framed cycle.
  task automatic run_entry_framed();
    longint first_idle;
    longint up;
    longint rise;
    longint expect_at;
    int     delays     [9] = '{0, 1, 20, 38, 39, 40, 41, 300, 5000};
    int     gaps       [2] = '{1, 200};
    entry_time = 40;
    refresh    = 5000;
    stay       = 0;

    // Link up from ACTIVE and from IDLE, the framing late by each delay
    for (int from_idle = 0; from_idle < 2; from_idle++) begin
      foreach (delays[i]) begin
        quiet_all();
        if (from_idle) tx_enter(first_idle);
        rx_framed = 0;
        link_down(3);
        up        = now_cycle();
        n_entries = 0;
        for (int k = 0; k < delays[i]; k++) begin
          `CHECK(!tx_idle_req && tx_state == PM_TX_ACTIVE,
                 ("framing %0d cycles after link-up: %s and request %0b in cycle %0d", delays[i],
                  tx_state.name(), tx_idle_req, now_cycle() - up))
          step();
        end
        rise      = now_cycle();
        rx_framed = 1;
        expect_at = (rise + 1 > up + 40) ? rise + 1 : up + 40;
        wait_tx_state(PM_TX_ENTRY, 100, "entry after framing");
        `CHECK(n_entries == 1 && t_idle_req == expect_at,
               ("framing %0d cycles after link-up from %s: %0d entries, request in cycle %0d, expected %0d",
                delays[i], from_idle ? "IDLE" : "ACTIVE", n_entries, t_idle_req - up,
                expect_at - up))
        tx_leave();
      end
    end

    // Framing low for one cycle at the end of the entry time and for a
    // longer run after it, with the link up
    foreach (gaps[g]) begin
      quiet_all();
      unacked = 1;
      step();
      unacked   = 0;
      up        = now_cycle();
      n_entries = 0;
      step(39);
      rx_framed = 0;
      step(gaps[g]);
      `CHECK(n_entries == 0 && tx_state == PM_TX_ACTIVE,
             ("framing low for %0d cycles: %0d entries, %s", gaps[g], n_entries, tx_state.name()))
      rise      = now_cycle();
      rx_framed = 1;
      wait_tx_state(PM_TX_ENTRY, 100, "entry after framing");
      `CHECK(n_entries == 1 && t_idle_req == rise + 1,
             ("framing low for %0d cycles: request in cycle %0d, expected %0d", gaps[g], t_idle_req - up,
              rise + 1 - up))
      tx_leave();
    end
  endtask

  // Each cause alone after the minimum hold, then groups of causes
  task automatic run_exit_causes();
    longint first_idle;
    entry_time = 20;
    refresh    = 5000;
    stay       = 10;
    for (int c = 1; c <= NUM_KINDS; c++) begin
      tx_enter(first_idle);
      step(HOLD + 5);
      if (c == PX_REFRESH) refresh = 10;
      else set_cause(c, 1);
      step();
      if (c == PX_SOFTWARE) sw_exit = 0;
      `CHECK(tx_exit_req && exit_cause == cause_of(c),
             ("cause %0d: exit %0b with cause %s", c, tx_exit_req, exit_cause.name()))
      `CHECK(evt_refresh == (c == PX_REFRESH), ("cause %0d: refresh event %0b", c, evt_refresh))
      refresh = 5000;
      tx_leave();
    end

    // Several causes at once: the lowest number is recorded
    for (int r = 0; r < 80; r++) begin
      logic [NUM_KINDS:1] set;
      int                 low;
      set = NUM_KINDS'($urandom_range(1, (1 << NUM_KINDS) - 1));
      if (r < 8) set = NUM_KINDS'((1 << (PX_HOLD - 1)) | (1 << r));
      low = NUM_CAUSES + 1;
      for (int c = 1; c <= NUM_KINDS; c++) begin
        if (set[c] && int'(cause_of(c)) < low) low = int'(cause_of(c));
      end
      tx_enter(first_idle);
      step(HOLD);
      for (int c = 1; c <= NUM_KINDS; c++) begin
        if (set[c] && c == PX_REFRESH) refresh = 0;
        else if (set[c]) set_cause(c, 1);
      end
      step();
      sw_exit = 0;
      `CHECK(tx_exit_req && int'(exit_cause) == low,
             ("causes %b: exit %0b with cause %s, expected %0d", set, tx_exit_req,
              exit_cause.name(), low))
      `CHECK(evt_refresh == (set == NUM_KINDS'(1 << (PX_REFRESH - 1))),
             ("causes %b: refresh event %0b", set, evt_refresh))
      refresh = 5000;
      tx_leave();
    end
  endtask

  // A cause in each cycle from the entry request to the idle start is owed,
  // and the exit follows the minimum hold
  task automatic run_exit_in_entry();
    entry_time = 30;
    refresh    = 5000;
    stay       = 0;
    for (int c = 1; c <= NUM_KINDS; c++) begin
      if (c == PX_REFRESH) continue;
      for (int k = 0; k <= idle_delay; k++) begin
        quiet_all();
        wait_tx_state(PM_TX_ENTRY, 200, "entry");
        step(k);
        set_cause(c, 1);
        step();
        if (c == PX_SOFTWARE) sw_exit = 0;
        wait_tx_state(PM_TX_EXIT, idle_delay + HOLD + 4, "exit after an owed cause");
        `CHECK(t_exit_req == t_idle_start + 1 + HOLD,
               ("cause %0d in entry cycle %0d: exit request in cycle %0d, expected %0d", c, k,
                t_exit_req, t_idle_start + 1 + HOLD))
        `CHECK(exit_cause == cause_of(c),
               ("cause %0d in entry cycle %0d: recorded %s", c, k, exit_cause.name()))
        quiet_all();
        unacked = 1;
        wait_tx_state(PM_TX_ACTIVE, 400, "return");
        step();
      end
    end
  endtask

  // A cause at each cycle of IDLE: no exit before the hold, at once after it
  task automatic run_min_hold();
    longint first_idle;
    longint expect_at;
    int     kinds      [8] = '{1, 2, 3, 4, 6, 7, 8, 9};
    entry_time = 10;
    refresh    = 5000;
    stay       = 0;
    for (int k = 0; k < HOLD + 8; k++) begin
      tx_enter(first_idle);
      step(k);
      expect_at = (k + 1 > HOLD) ? first_idle + k + 1 : first_idle + HOLD;
      set_cause(kinds[k%8], 1);
      step();
      sw_exit = 0;
      wait_tx_state(PM_TX_EXIT, HOLD + 4, "exit");
      `CHECK(t_exit_req == expect_at,
             ("cause in IDLE cycle %0d: exit request in cycle %0d, expected %0d", k, t_exit_req,
              expect_at))
      tx_leave();
    end
  endtask

  // HOLD of either side: no entry while set, the count restarting when it
  // clears, an exit after the minimum hold, and both cleared with the link
  task automatic run_hold();
    longint first_idle;
    longint start;
    longint expect_at;
    entry_time = 40;
    refresh    = 5000;
    stay       = 100;
    for (int side = 0; side < 2; side++) begin
      // Partner or own HOLD in each IDLE cycle around the minimum hold
      for (int k = 0; k < HOLD + 4; k++) begin
        tx_enter(first_idle);
        step(k);
        expect_at = (k + 1 > HOLD) ? first_idle + k + 1 : first_idle + HOLD;
        if (side == 0) partner_hold = 1;
        else {own_hold, own_urgent} = 2'b11;
        step();
        wait_tx_state(PM_TX_EXIT, HOLD + 4, "exit on HOLD");
        `CHECK(t_exit_req == expect_at && exit_cause == PX_HOLD,
               ("HOLD %0d in IDLE cycle %0d: exit in cycle %0d with cause %s, expected %0d",
                side, k, t_exit_req, exit_cause.name(), expect_at))

        // Still set: STAY and ACTIVE without an entry
        n_entries = 0;
        step(int'(stay) + 3 * int'(entry_time));
        `CHECK(n_entries == 0 && tx_state == PM_TX_ACTIVE,
               ("HOLD %0d held: %0d entries, %s", side, n_entries, tx_state.name()))
        start = now_cycle();
        quiet_all();
        wait_tx_state(PM_TX_ENTRY, 100, "entry after HOLD");
        `CHECK(
            t_idle_req == start + 40,
            ("HOLD %0d cleared in cycle %0d: entry request in cycle %0d", side, start, t_idle_req))
        tx_leave();
      end

      // A one-cycle HOLD just before the decision restarts the count
      quiet_all();
      unacked = 1;
      step();
      unacked = 0;
      start   = now_cycle();
      step(38);
      if (side == 0) partner_hold = 1;
      else own_hold = 1;
      step();
      quiet_all();
      wait_tx_state(PM_TX_ENTRY, 100, "entry after a HOLD pulse");
      `CHECK(t_idle_req == start + 79,
             ("HOLD %0d pulse: entry request in cycle %0d, expected %0d", side, t_idle_req,
              start + 79))
      tx_leave();

      // Leaving the active state in IDLE with HOLD set, then no entry until
      // HOLD clears
      tx_enter(first_idle);
      step(5);
      if (side == 0) partner_hold = 1;
      else own_hold = 1;
      active = 0;
      step();
      `CHECK(tx_state == PM_TX_ACTIVE && !tx_hold,
             ("HOLD %0d: %s after the link left", side, tx_state.name()))
      step(2);
      active    = 1;
      n_entries = 0;
      step(200);
      `CHECK(n_entries == 0, ("HOLD %0d: entry with HOLD set after the link returned", side))
      quiet_all();
      wait_tx_state(PM_TX_ENTRY, 100, "entry after the link returned");
      tx_leave();
    end
  endtask

  // An own HOLD that is not urgent blocks the entry but leaves IDLE to the
  // refresh or another cause. Once urgent it ends IDLE after the minimum
  // hold, as the partner's HOLD does.
  task automatic run_hold_urgent();
    longint first_idle;
    longint expect_at;
    int     refreshes;
    int     marks      [4] = '{0, 5, HOLD - 1, HOLD + 3};
    entry_time = 40;
    refresh    = 400;
    stay       = 60;

    // Own HOLD from several IDLE cycles: the refresh ends IDLE and counts as
    // a refresh alone, and no entry follows while the HOLD stays
    foreach (marks[i]) begin
      tx_enter(first_idle);
      step(marks[i]);
      own_hold  = 1;
      refreshes = n_refresh;
      wait_tx_state(PM_TX_EXIT, int'(refresh) + 8, "refresh exit with own HOLD");
      `CHECK(
          t_exit_req == first_idle + int'(refresh) + 1 && exit_cause == PX_REFRESH &&
             n_refresh == refreshes + 1,
          ("own HOLD from IDLE cycle %0d: exit in IDLE cycle %0d with cause %s, %0d refreshes",
              marks[i], t_exit_req - first_idle, exit_cause.name(), n_refresh - refreshes))
      n_entries = 0;
      step(int'(stay) + 3 * int'(entry_time));
      `CHECK(n_entries == 0 && tx_state == PM_TX_ACTIVE,
             ("own HOLD held after a refresh exit: %0d entries, %s", n_entries, tx_state.name()))
    end

    // The partner's exit wakes the receiver and is no exit cause
    tx_enter(first_idle);
    own_hold = 1;
    rx_enter();
    rx_wake_up();
    rx_frame(2);
    step(10);
    `CHECK(tx_state == PM_TX_IDLE && rx_state == PM_RX_ACTIVE && n_catch_ups > 0,
           ("own HOLD through the partner's exit: %s, %s", tx_state.name(), rx_state.name()))
    wait_tx_state(PM_TX_EXIT, int'(refresh), "refresh exit after the partner's exit");
    `CHECK(
        t_exit_req == first_idle + int'(refresh) + 1 && exit_cause == PX_REFRESH,
        ("own HOLD after the partner's exit: exit in IDLE cycle %0d with cause %s", t_exit_req - first_idle, exit_cause.name()))

    // The partner's exit with its HOLD set in the flits that follow
    tx_enter(first_idle);
    own_hold = 1;
    rx_enter();
    rx_wake_up();
    rx_frame(2);
    step(10);
    expect_at    = now_cycle() + 1;
    partner_hold = 1;
    step();
    wait_tx_state(PM_TX_EXIT, 4, "exit on the partner's HOLD");
    `CHECK(
        t_exit_req == expect_at && exit_cause == PX_HOLD,
        ("partner's HOLD after its exit: exit in cycle %0d with cause %s, expected %0d", t_exit_req, exit_cause.name(), expect_at))
    tx_leave();

    // Own HOLD from the first IDLE cycle, urgent from each cycle around the
    // minimum hold
    for (int k = 0; k < HOLD + 4; k++) begin
      tx_enter(first_idle);
      own_hold = 1;
      step(k);
      expect_at  = (k + 1 > HOLD) ? first_idle + k + 1 : first_idle + HOLD;
      own_urgent = 1;
      step();
      wait_tx_state(PM_TX_EXIT, HOLD + 4, "exit on an urgent HOLD");
      `CHECK(t_exit_req == expect_at && exit_cause == PX_HOLD,
             ("urgent from IDLE cycle %0d: exit in cycle %0d with cause %s, expected %0d", k,
              t_exit_req, exit_cause.name(), expect_at))
      tx_leave();
    end

    // Urgent HOLD rising in each cycle of ENTRY: the entry goes ahead and
    // the exit follows the minimum hold
    for (int k = 0; k <= idle_delay; k++) begin
      quiet_all();
      wait_tx_state(PM_TX_ENTRY, 200, "entry");
      step(k);
      {own_hold, own_urgent} = 2'b11;
      step();
      wait_tx_state(PM_TX_EXIT, idle_delay + HOLD + 4, "exit after an urgent HOLD in ENTRY");
      `CHECK(t_exit_req == t_idle_start + 1 + HOLD && exit_cause == PX_HOLD,
             ("urgent in entry cycle %0d: exit in cycle %0d with cause %s, expected %0d", k,
              t_exit_req, exit_cause.name(), t_idle_start + 1 + HOLD))
      quiet_all();
      unacked = 1;
      wait_tx_state(PM_TX_ACTIVE, 400, "return");
      step();
    end

    // Own HOLD rising in ENTRY and urgent well after the minimum hold
    quiet_all();
    wait_tx_state(PM_TX_ENTRY, 200, "entry");
    own_hold = 1;
    wait_tx_state(PM_TX_IDLE, idle_delay + 4, "IDLE with own HOLD");
    first_idle = now_cycle();
    step(3 * HOLD);
    `CHECK(tx_state == PM_TX_IDLE,
           ("own HOLD from ENTRY: %s before it was urgent", tx_state.name()))
    expect_at  = now_cycle() + 1;
    own_urgent = 1;
    step();
    wait_tx_state(PM_TX_EXIT, 4, "exit on an urgent HOLD after ENTRY");
    `CHECK(
        t_exit_req == expect_at && exit_cause == PX_HOLD,
        ("urgent after ENTRY: exit in cycle %0d with cause %s, expected %0d", t_exit_req, exit_cause.name(), expect_at))
    tx_leave();

    // Own HOLD that is not urgent blocks the entry from ACTIVE
    quiet_all();
    own_hold  = 1;
    n_entries = 0;
    step(int'(stay) + 3 * int'(entry_time));
    `CHECK(n_entries == 0 && tx_state == PM_TX_ACTIVE,
           ("own HOLD in ACTIVE: %0d entries, %s", n_entries, tx_state.name()))
    quiet_all();
    wait_tx_state(PM_TX_ENTRY, int'(entry_time) + 4, "entry after own HOLD");
    tx_leave();
  endtask

  // Refresh timer from the start of IDLE, stay time and the entry count in it
  task automatic run_refresh_stay();
    longint first_idle;
    int     refresh_values[6] = '{0, 10, 31, 32, 100, 777};
    int     stay_values   [5] = '{0, 1, 5, 60, 300};
    entry_time = 50;
    stay       = 0;
    foreach (refresh_values[r]) begin
      refresh = pm_time_t'(refresh_values[r]);
      tx_enter(first_idle);
      wait_tx_state(PM_TX_EXIT, refresh_values[r] + HOLD + 4, "refresh exit");
      expect_at_refresh(first_idle, refresh_values[r]);
      unacked = 1;
      wait_tx_state(PM_TX_ACTIVE, 400, "return");
      step();
    end

    // The entry count runs in STAY, so the entry follows the stay or the
    // count, whichever ends later
    refresh = 40;
    foreach (stay_values[s]) begin
      stay = pm_time_t'(stay_values[s]);
      quiet_all();
      wait_tx_state(PM_TX_EXIT, 400, "refresh exit");
      wait_tx_state(PM_TX_ACTIVE, 400, "stay");
      `CHECK(
          now_cycle() == t_exit_done + 1 + stay_values[s],
          ("stay %0d: ACTIVE %0d cycles after the exit", stay_values[s], now_cycle() - t_exit_done))
      wait_tx_state(PM_TX_ENTRY, 400, "entry after stay");
      `CHECK(
          t_idle_req == ((stay_values[s] >= 50) ? t_exit_done + stay_values[s] + 2 :
                                                      t_exit_done + 51),
          ("stay %0d: entry request %0d cycles after the exit", stay_values[s],
              t_idle_req - t_exit_done))
    end
    tx_leave();
  endtask

  // --------------------------------------------------------------------------
  // Refresh cap from the budget count
  // --------------------------------------------------------------------------
  // Budget at an entry decision fresh cycles after the cycle that follows
  // the exit done
  function automatic int budget_after(input int fresh);
    int left;
    left = budget_load(partner_blocks) - fresh;
    return (left > 0) ? left : 0;
  endfunction

  // Waits for the refresh exit of the idle period that starts at first_idle
  task automatic expect_refresh_exit(input longint first_idle, input int interval,
                                     input string what);
    int refreshes;
    refreshes = n_refresh;
    wait_tx_state(PM_TX_EXIT, interval + HOLD + 8, {what, ": refresh exit"});
    `CHECK(
        t_exit_req == first_idle + interval + 1 && exit_cause == PX_REFRESH && n_refresh == refreshes + 1,
        ("%s: exit request %0d cycles after the start of IDLE with cause %s, expected %0d", what, t_exit_req - first_idle, exit_cause.name(), interval + 1))
  endtask

  // The entry decision came fresh cycles after the exit done, with the
  // budget as planned
  task automatic expect_decision(input longint fresh, input int budget, input string what);
    `CHECK(
        t_idle_req - t_exit_done - 2 == fresh && r_budget == budget,
        ("%s: entry decision %0d cycles after the exit done, budget %0d, expected %0d and %0d", what, t_idle_req - t_exit_done - 1, r_budget, fresh + 1, budget))
  endtask

  // One idle period after the exit in progress: the timers are set in EXIT,
  // the entry follows the stay and the entry time with nothing else to do,
  // and REFRESH is written again after write_at IDLE cycles when write_at is
  // not negative. The decision comes the longer of the stay and the entry
  // time less one after the cycle that follows the exit done.
  task automatic fresh_round(input int refresh_value, input int entry_value, input int stay_value,
                             input int write_at, input int new_refresh, input string what);
    longint first_idle;
    int     fresh;
    int     budget;
    int     cap;
    int     interval;
    `CHECK(tx_state == PM_TX_EXIT, ("%s: round started in %s", what, tx_state.name()))
    refresh    = pm_time_t'(refresh_value);
    entry_time = pm_time_t'(entry_value);
    stay       = pm_time_t'(stay_value);
    fresh      = (stay_value > entry_value - 1) ? stay_value : entry_value - 1;
    budget     = budget_after(fresh);
    cap        = refresh_cap(budget);
    interval   = refresh_interval(cap, refresh_value);
    tx_enter(first_idle);
    expect_decision(fresh, budget, what);
    if (write_at >= 0) begin
      step(int'(first_idle + write_at - now_cycle()));
      refresh  = pm_time_t'(new_refresh);
      interval = refresh_interval(cap, new_refresh);
      if (interval < write_at) interval = write_at;
    end
    expect_refresh_exit(first_idle, interval, what);
  endtask

  // Link down and up with a new exit length of the partner, and the first
  // idle period after it, which takes the floor
  task automatic new_exit_length(input int blocks);
    longint first_idle;
    link_down(3);
    partner_blocks = pm_exit_t'(blocks);
    step(2);
    tx_enter(first_idle);
    expect_refresh_exit(first_idle, refresh_interval(REFRESH_FLOOR, int'(refresh)), $sformatf(
                        "after link-up with %0d exit blocks", blocks));
  endtask

  // Exit by software after the hold and on to STAY
  task automatic exit_to_stay();
    longint first_idle;
    tx_enter(first_idle);
    step(HOLD + 10);
    sw_exit = 1;
    step();
    sw_exit = 0;
    wait_tx_state(PM_TX_STAY, 400, "stay");
  endtask

  // The first idle period after reset, after each return of the link, and
  // after a reset or link loss in STAY takes the floor
  task automatic run_refresh_short();
    longint first_idle;
    longint done_at;
    int     values     [8] = '{6144, 100, 3071, 3072, 3073, 4000, 7000, 65535};
    entry_time = 50;
    stay       = 0;
    foreach (values[v]) begin
      refresh = pm_time_t'(values[v]);
      if (v > 0) begin
        link_down(3);
        step(2);
      end
      tx_enter(first_idle);
      `CHECK(r_budget == 0,
             ("REFRESH %0d: budget %0d at the first entry of the link", values[v], r_budget))
      expect_refresh_exit(first_idle, refresh_interval(REFRESH_FLOOR, values[v]), $sformatf(
                          "REFRESH %0d after link-up", values[v]));
      unacked = 1;
      wait_tx_state(PM_TX_ACTIVE, 400, "return");
      step();
    end

    // The link leaves the active state in STAY after an exit, then is kept
    refresh = pm_time_t'(PM_REFRESH_DEFAULT);
    stay    = pm_time_t'(PM_STAY_DEFAULT);
    exit_to_stay();
    step(20);
    link_down(2);
    step(2);
    tx_enter(first_idle);
    `CHECK(r_budget == 0, ("budget %0d at the first entry after the link left in STAY", r_budget))
    expect_refresh_exit(first_idle, REFRESH_FLOOR, "link lost in STAY");
    fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0, "link kept");

    // Reset in STAY with the link up
    unacked = 1;
    wait_tx_state(PM_TX_ACTIVE, 400 + int'(stay), "return");
    exit_to_stay();
    step(20);
    rst_n = 0;
    step(3);
    rst_n = 1;
    step(2);
    tx_enter(first_idle);
    `CHECK(r_budget == 0, ("budget %0d at the first entry after a reset in STAY", r_budget))
    expect_refresh_exit(first_idle, REFRESH_FLOOR, "reset in STAY");
    fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0,
                "link kept after the reset");

    // The link leaves in the cycle of the first flit after the exit, so the
    // budget is not loaded
    wait_tx_state(PM_TX_EXIT, 10, "exit");
    done_at = t_exit_req + TBLOCK_WORDS * int'(partner_blocks) + 2 + flit_wait;
    step(int'(done_at - now_cycle()));
    active = 0;
    step();
    `CHECK(t_exit_done == done_at, ("first flit in cycle %0d, expected %0d", t_exit_done, done_at))
    active = 1;
    step(2);
    tx_enter(first_idle);
    `CHECK(r_budget == 0, ("budget %0d after the link left with the first flit", r_budget))
    expect_refresh_exit(first_idle, REFRESH_FLOOR, "link lost with the first flit");
    fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0,
                "link kept after the first flit");
  endtask

  // Idle periods that start in the first ACTIVE cycle after the stay or
  // later, with the budget on both sides of REFRESH and of the floor, at
  // several exit lengths, and with REFRESH written in IDLE
  task automatic run_refresh_fresh();
    int load;
    int short_lengths[2] = '{4, 2};
    entry_time = pm_time_t'(PM_ENTRY_DEFAULT);
    refresh    = pm_time_t'(PM_REFRESH_DEFAULT);
    stay       = pm_time_t'(PM_STAY_DEFAULT);
    new_exit_length(PM_EXIT_DEFAULT);
    load = budget_load(partner_blocks);

    // Defaults, then REFRESH at the budget, one above and far above
    fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0, "defaults");
    fresh_round(load - PM_STAY_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0,
                "REFRESH at the budget");
    fresh_round(load - PM_STAY_DEFAULT + 1, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0,
                "REFRESH one above the budget");
    fresh_round(65535, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0, "REFRESH at its top");

    // The budget around the floor, by a longer entry time
    fresh_round(PM_REFRESH_DEFAULT, load - REFRESH_FLOOR, PM_STAY_DEFAULT, -1, 0,
                "budget one above the floor");
    fresh_round(PM_REFRESH_DEFAULT, load - REFRESH_FLOOR + 1, PM_STAY_DEFAULT, -1, 0,
                "budget at the floor");
    fresh_round(PM_REFRESH_DEFAULT, load - REFRESH_FLOOR + 2, PM_STAY_DEFAULT, -1, 0,
                "budget one below the floor");
    fresh_round(2000, load - REFRESH_FLOOR + 2, PM_STAY_DEFAULT, -1, 0,
                "budget below the floor, REFRESH lower");

    // The longest cap: no stay and the shortest entry time
    fresh_round(65535, PM_MIN_QUIET, 0, -1, 0, "no stay, REFRESH at its top");
    fresh_round(load - PM_MIN_QUIET, PM_MIN_QUIET, 0, -1, 0,
                "no stay, REFRESH one below the budget");

    // REFRESH written in IDLE is read at once, up to the cap latched at the
    // entry
    fresh_round(4000, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, 1000, 7000, "raised past the cap");
    fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, 2000, 65535,
                "raised to the top");
    fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, 1000, 4000,
                "lowered to 4000");
    fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, 1000, 500,
                "lowered below the IDLE time");
    fresh_round(2000, load - REFRESH_FLOOR + 2, PM_STAY_DEFAULT, 1000, 5000,
                "floor, raised past it");
    fresh_round(PM_REFRESH_DEFAULT, load - REFRESH_FLOOR + 2, PM_STAY_DEFAULT, 1000, 2000,
                "floor, lowered below it");

    // The longest exit
    entry_time = pm_time_t'(PM_ENTRY_DEFAULT);
    refresh    = pm_time_t'(PM_REFRESH_DEFAULT);
    stay       = pm_time_t'(PM_STAY_DEFAULT);
    new_exit_length(15);
    load = budget_load(partner_blocks);
    fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0,
                "15 blocks, defaults");
    fresh_round(PM_REFRESH_DEFAULT, load - REFRESH_FLOOR, PM_STAY_DEFAULT, -1, 0,
                "15 blocks, budget one above the floor");
    fresh_round(PM_REFRESH_DEFAULT, load - REFRESH_FLOOR + 2, PM_STAY_DEFAULT, -1, 0,
                "15 blocks, budget one below the floor");
    fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, 1000, 7000,
                "15 blocks, raised past the cap");

    // The shortest exit, and a request below it, which the exit raises
    foreach (short_lengths[k]) begin
      entry_time = pm_time_t'(PM_ENTRY_DEFAULT);
      refresh    = pm_time_t'(PM_REFRESH_DEFAULT);
      stay       = pm_time_t'(PM_STAY_DEFAULT);
      new_exit_length(short_lengths[k]);
      fresh_round(PM_REFRESH_DEFAULT, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0, $sformatf(
                  "%0d blocks, defaults", short_lengths[k]));
      fresh_round(7000, PM_ENTRY_DEFAULT, PM_STAY_DEFAULT, -1, 0, $sformatf(
                  "%0d blocks, REFRESH above the budget", short_lengths[k]));
    end
  endtask

  // An exit, traffic until the entry decision falls a given number of
  // cycles after the exit done, and the idle period that follows
  task automatic traffic_round(input longint fresh, input string what);
    longint first_idle;
    longint release_at;
    int     budget;
    int     limit;
    `CHECK(tx_state == PM_TX_EXIT, ("%s: round started in %s", what, tx_state.name()))
    limit = int'(entry_time);
    set_cause(PX_CHUNK, 1);
    wait_tx_state(PM_TX_STAY, 400, {what, ": stay"});
    release_at = t_exit_done + fresh - limit + 2;
    while (now_cycle() < release_at) step();
    budget = budget_after(int'(fresh));
    tx_enter(first_idle);
    expect_decision(fresh, budget, what);
    expect_refresh_exit(first_idle, refresh_interval(refresh_cap(budget), int'(refresh)), what);
  endtask

  task automatic run_refresh_after_traffic();
    int load;
    entry_time = pm_time_t'(PM_ENTRY_DEFAULT);
    refresh    = pm_time_t'(PM_REFRESH_DEFAULT);
    stay       = pm_time_t'(PM_STAY_DEFAULT);
    new_exit_length(PM_EXIT_DEFAULT);
    load = budget_load(partner_blocks);

    traffic_round(1700, "short traffic");
    traffic_round(load - PM_REFRESH_DEFAULT, "traffic to the budget at REFRESH");
    traffic_round(load - PM_REFRESH_DEFAULT + 1, "traffic to the budget one below REFRESH");
    traffic_round(load - REFRESH_FLOOR - 1, "traffic to the budget one above the floor");
    traffic_round(load - REFRESH_FLOOR, "traffic to the budget at the floor");
    traffic_round(load - REFRESH_FLOOR + 1, "traffic to the budget one below the floor");
    traffic_round(load - 1, "traffic to the budget at 1");
    traffic_round(load, "traffic to the budget at 0");
    traffic_round(load + 256, "traffic past the budget");
    traffic_round(8192 + 300, "traffic past the 13-bit range");
    traffic_round(70000, "traffic past the 16-bit range");
    traffic_round(1536, "traffic as long as the stay");
  endtask

  task automatic expect_at_refresh(input longint first_idle, input int value);
    longint expect_at;
    expect_at = first_idle + ((value >= HOLD - 1) ? value + 1 : HOLD);
    `CHECK(
        t_exit_req == expect_at && exit_cause == PX_REFRESH && n_refresh > 0,
        ("refresh %0d: exit request %0d cycles after the start of IDLE with cause %s", value, t_exit_req - first_idle, exit_cause.name()))
  endtask

  // Receive entry by lost IDLE flits: 8 cycles of all map lanes invalid
  task automatic run_rx_invalid();
    for (int m = 0; m < 6; m++) begin
      phy_mask_t lanes;
      int        one;
      rx_map = pick_map(m, rx_half);
      link_down(4);
      step(2);
      lanes  = map_lanes(rx_map, rx_half);
      enable = (m != 5);
      for (int len = 1; len <= 9; len++) begin
        longint first;
        rx_valid = ~lanes;
        first = now_cycle();
        step(len);
        rx_valid = '1;
        if (len < PM_INVALID_ENTRY) begin
          step(2);
          `CHECK(rx_state == PM_RX_ACTIVE, ("map %0d: %0d invalid cycles entered idle", m, len))

          // One valid map lane holds off the entry
          do one = $urandom_range(NUM_PHY_LANES - 1); while (!lanes[one]);
          rx_valid = '0;
          rx_valid[one] = 1'b1;
          step(20);
          `CHECK(rx_state == PM_RX_ACTIVE,
                 ("map %0d: valid lane %0d did not hold off idle", m, one))
          rx_valid = '1;
        end else if (m == 5) begin
          `CHECK(rx_state == PM_RX_ACTIVE,
                 ("map %0d: %0d invalid cycles entered idle with idle turned off", m, len))
        end else begin
          `CHECK(rx_state == PM_RX_IDLE && t_wake < first,
                 ("map %0d: receiver %s after %0d invalid cycles", m, rx_state.name(), len))

          // Lanes outside the map neither hold off nor cause a wake
          rx_valid = '0;
          phy_rx_elec_idle = lanes;
          step(20);
          phy_rx_elec_idle = '1;
          step(3);
          phy_rx_elec_idle = lanes;
          step(10);
          `CHECK(rx_state == PM_RX_IDLE, ("map %0d: lane outside the map woke the receiver", m))
          rx_wake_up();
          rx_frame(1);
          step();
          `CHECK(rx_state == PM_RX_ACTIVE, ("map %0d: receiver not back in ACTIVE", m))
        end
        step(3);
      end
    end
    enable = 1;
  endtask

  // Wake only after every map lane showed electrical idle, false wake, and
  // the exit failures
  task automatic run_rx_exit();
    int limit;
    rx_map  = straight_map();
    rx_half = 0;
    rx_fec  = 1'b0;
    link_down(3);
    step(2);

    // A lane still driven holds off the wake until it has shown idle
    rx_idle_flit = 1;
    step();
    rx_idle_flit = 0;
    rx_valid = '0;
    phy_rx_elec_idle = '1;
    phy_rx_elec_idle[5] = 0;
    step(30);
    `CHECK(rx_state == PM_RX_IDLE, ("woke before every lane showed electrical idle"))
    phy_rx_elec_idle[5] = 1;
    step();
    phy_rx_elec_idle[5] = 0;
    step();
    `CHECK(rx_state == PM_RX_WAKE, ("no wake on the first lane to clear"))

    // False wake: every lane idle again before a comma
    phy_rx_elec_idle = '1;
    step();
    `CHECK(rx_state == PM_RX_IDLE && evt_false_wake, ("no false wake"))
    step(5);
    phy_rx_elec_idle[0] = 0;
    step();
    `CHECK(rx_state == PM_RX_WAKE, ("no second wake"))

    // After a comma, lanes idle again are no false wake, and the watch fails
    exit_comma = 1;
    step();
    exit_comma = 0;
    phy_rx_elec_idle = '1;
    n_fails = 0;
    step(frame_limit(own_blocks) + 2);
    `CHECK(
        rx_state == PM_RX_WAKE && n_false_wakes == 1 && n_fails == 1,
        ("after a comma: state %s, %0d false wakes, %0d failures", rx_state.name(), n_false_wakes, n_fails))
    link_down(2);

    // Framing watch for every exit length
    for (int b = 0; b <= 15; b++) begin
      own_blocks = pm_exit_t'(b);
      limit = frame_limit(own_blocks);
      n_fails = 0;
      rx_enter();
      rx_wake_up();
      step(limit + 4);
      `CHECK(n_fails == 1 && t_retrain == t_wake + limit + 1,
             ("blocks %0d: %0d retrain requests, last in cycle %0d, expected %0d", b, n_fails,
              t_retrain, t_wake + limit + 1))
      link_down(2);
    end

    // Framed in the last cycle of the watch
    own_blocks = pm_exit_t'(PM_EXIT_DEFAULT);
    limit = frame_limit(own_blocks);
    n_fails = 0;
    rx_enter();
    rx_wake_up();
    step(limit);
    exit_framed = 1;
    step();
    exit_framed = 0;
    step(5);
    `CHECK(rx_state == PM_RX_FRAME && n_fails == 0, ("framed at the limit: %s", rx_state.name()))
    exit_marker = 1;
    step();
    exit_marker = 0;

    // Offset error in WAKE and in FRAME
    for (int f = 0; f < 2; f++) begin
      n_fails = 0;
      n_catch_ups = 0;
      rx_enter();
      rx_wake_up();
      step(20);
      if (f == 1) begin
        exit_framed = 1;
        step();
        exit_framed = 0;
        step(5);
      end
      exit_offset_err = 1;
      step();
      exit_offset_err = 0;
      step(40);
      `CHECK(n_fails == 1 && rx_state == (f ? PM_RX_FRAME : PM_RX_WAKE) && rx_idle,
             ("offset error %0d: %0d retrain requests, state %s", f, n_fails, rx_state.name()))
      exit_marker = 1;
      step();
      exit_marker = 0;
      step();
      `CHECK(rx_state != PM_RX_ACTIVE && n_catch_ups == 0, ("exit went on after a failure"))
      link_down(2);
      `CHECK(rx_state == PM_RX_ACTIVE && n_catch_ups == 0, ("not ACTIVE after the link left"))
    end

    // Normal exit with the catch-up request
    n_catch_ups = 0;
    rx_enter();
    rx_wake_up();
    rx_frame(2);
    step();
    `CHECK(n_catch_ups == 1 && rx_state == PM_RX_ACTIVE, ("%0d catch-up requests", n_catch_ups))
  endtask

  // The link leaves the active state in each state of both machines
  task automatic run_leave_active();
    longint first_idle;
    entry_time = 20;
    refresh    = 400;
    stay       = 300;
    idle_delay = 60;
    for (int s = 0; s < 5; s++) begin
      for (int r = 0; r < 5; r++) begin
        quiet_all();
        rx_valid         = '1;
        phy_rx_elec_idle = '0;
        link_down(3);
        step(2);
        case (s)
          1: wait_tx_state(PM_TX_ENTRY, 100, "entry");
          2: tx_enter(first_idle);
          3, 4: begin
            tx_enter(first_idle);
            step(HOLD);
            ack_owed = 1;
            step(3);
            if (s == 4) wait_tx_state(PM_TX_STAY, 400, "stay");
          end
          default: unacked = 1;
        endcase

        // Receive state 4 is a failed exit
        if (r >= 1) rx_enter();
        if (r >= 2) rx_wake_up();
        if (r >= 3) begin
          exit_framed = 1;
          step();
          exit_framed = 0;
        end
        if (r == 4) begin
          exit_offset_err = 1;
          step();
          exit_offset_err = 0;
        end
        step(2);
        `CHECK(int'(tx_state) == s && int'(rx_state) == ((r == 4) ? 3 : r),
               ("tx %s rx %s before the link left", tx_state.name(), rx_state.name()))
        active = 0;
        step();
        `CHECK(
            tx_state == PM_TX_ACTIVE && rx_state == PM_RX_ACTIVE && phy_rx_low_power == '0 &&
               !tx_hold && !rx_idle && !rx_gate,
            ("tx %0d rx %0d: idle kept after the link left", s, r))
        step(2);
        active = 1;
        quiet_all();
        ack_owed = 1;
        step(2);
      end
    end
  endtask

  // Counters at their limits: a long quiet run, a long ENTRY, REFRESH at its
  // top, which the entry after so long a quiet run caps to the floor, and a
  // failed exit held in WAKE
  task automatic run_limits();
    longint first_idle;
    int     limit;
    enable     = 0;
    entry_time = '1;
    refresh    = '1;
    stay       = 0;
    step(70000);
    `CHECK(n_entries == 0, ("entry with idle disabled"))
    enable = 1;
    step();
    `CHECK(tx_idle_req, ("no entry at once after a saturated quiet run"))
    tx_leave();

    idle_delay = 70000;
    tx_enter(first_idle);
    `CHECK(first_idle - t_idle_req == 70001, ("ENTRY lasted %0d cycles", first_idle - t_idle_req))
    idle_delay = 9;
    wait_tx_state(PM_TX_EXIT, 70000, "refresh exit");
    `CHECK(
        t_exit_req == first_idle + REFRESH_FLOOR + 1 && exit_cause == PX_REFRESH,
        ("REFRESH at its top: exit request %0d cycles after the start of IDLE", t_exit_req - first_idle))
    unacked = 1;
    wait_tx_state(PM_TX_ACTIVE, 400, "return");

    // The watch stops counting at its top, with the retrain request pending
    limit   = frame_limit(own_blocks);
    n_fails = 0;
    rx_enter();
    rx_wake_up();
    step(1000);
    `CHECK(n_fails == 1 && rx_state == PM_RX_WAKE,
           ("held failed exit: %0d retrain requests, %s", n_fails, rx_state.name()))
    link_down(2);
    `CHECK(t_retrain == t_wake + limit + 1, ("retrain request in cycle %0d", t_retrain))
  endtask

  // ==========================================================================
  // Random stimulus
  // ==========================================================================
  typedef enum int {
    P_LINK,
    P_GOING,
    P_IDLE,
    P_GLITCH,
    P_WAKING,
    P_FRAMING,
    P_DOWN
  } partner_e;

  partner_e p_state;
  int       p_wait;
  int       p_count;
  int       p_fate;
  longint   p_low_power_off;
  int       p_skew          [NUM_PHY_LANES];
  int       p_marker_in;

  // Calm stretches, with no exit cause, the partner awake and the link up,
  // let idle periods run to their refresh exits at REFRESH values on both
  // sides of the floor and of the cap. Their draws take a seed of their own.
  localparam int CALM_EVERY = 25000;
  localparam int CALM_MIN = 7000;
  localparam int CALM_MAX = 12000;

  int       calm_seed = 1;
  int       calm_left;
  int       calm_count;
  pm_time_t calm_refresh;
  pm_time_t refresh_base;

  task automatic calm_start(input int k);
    int limit;
    int fresh;
    int budget;
    int value;
    if (k % CALM_EVERY != CALM_EVERY / 2) return;
    calm_left = CALM_MIN + {$random(calm_seed)} % (CALM_MAX - CALM_MIN + 1);
    enable = 1;
    partner_support = 1;
    if (entry_time == 0) entry_time = pm_time_t'(1 + {$random(calm_seed)} % 60);

    // Budget at an entry after a refresh exit, which comes the longer of
    // the stay and the entry limit less one after the first flit
    limit  = (int'(entry_time) < PM_MIN_QUIET) ? PM_MIN_QUIET : int'(entry_time);
    fresh  = (int'(stay) > limit - 1) ? int'(stay) : limit - 1;
    budget = budget_after(fresh);
    case (calm_count % 4)
      0: value = budget + 1 + {$random(calm_seed)} % 2000;
      1: value = REFRESH_FLOOR + 1 + {$random(calm_seed)} % 3000;
      2: value = budget - 2 + {$random(calm_seed)} % 5;
      default: value = 1000 + {$random(calm_seed)} % 2000;
    endcase
    calm_refresh = pm_time_t'(value);
    calm_count++;
  endtask

  task automatic random_tx_inputs();
    logic [7:0] level;
    bit         urgent_start;
    level = {egr_valid, replay_busy, unacked, ack_owed, nak_owed, cred_owed};
    for (int i = 0; i < 8; i++) begin
      if (level[i]) level[i] = ($urandom_range(7) != 0);
      else level[i] = ($urandom_range(cause_rate - 1) == 0);
    end
    {egr_valid, replay_busy, unacked, ack_owed, nak_owed, cred_owed} = level;

    // A flit in progress lasts a few cycles, a HOLD a few hundred
    if (flit_busy) flit_busy = ($urandom_range(3) != 0);
    else flit_busy = ($urandom_range(4 * cause_rate - 1) == 0);
    if (own_hold) own_hold = ($urandom_range(255) != 0);
    else own_hold = ($urandom_range(40 * cause_rate - 1) == 0);

    // An own HOLD is urgent from its first cycle in half of the cases, turns
    // urgent a few cycles later in a quarter and never in the rest. Further
    // urgent HOLDs start in IDLE, where the draws above start too few to
    // give more than one or two HOLD exits in a run. These draws take a seed
    // of their own so that the other draws stay as they were.
    urgent_start = ({$random(urgent_seed)} % (2 * cause_rate) == 0);
    if (!own_hold && tx_state == PM_TX_IDLE && urgent_start) begin
      own_hold    = 1;
      urgent_plan = 0;
    end
    if (!own_hold) begin
      own_urgent  = 0;
      urgent_plan = {$random(urgent_seed)} % 4;
    end else if (urgent_plan < 2) begin
      own_urgent  = 1;
      urgent_plan = 2;
    end else if (own_urgent) begin
      own_urgent = ({$random(urgent_seed)} % 64 != 0);
    end else if (urgent_plan == 2) begin
      own_urgent = ({$random(urgent_seed)} % 8 == 0);
    end
    if (partner_hold) partner_hold = ($urandom_range(255) != 0);
    else partner_hold = ($urandom_range(40 * cause_rate - 1) == 0);
    sw_exit = ($urandom_range(cause_rate * 5) == 0);
    if ($urandom_range(4000) == 0 && calm_left == 0) enable = !enable || ($urandom_range(3) != 0);
    if ($urandom_range(4000) == 0 && calm_left == 0)
      partner_support = !partner_support || ($urandom_range(3) != 0);
    if ($urandom_range(3000) == 0 && calm_left == 0)
      entry_time = pm_time_t'($urandom_range(3) == 0 ? 0 : $urandom_range(1, 60));
    if ($urandom_range(3000) == 0) refresh_base = pm_time_t'($urandom_range(300));
    if ($urandom_range(3000) == 0) stay = pm_time_t'($urandom_range(120));
    if ($urandom_range(3000) == 0) own_blocks = pm_exit_t'($urandom_range(15));

    // No exit cause in a calm stretch
    refresh = refresh_base;
    if (calm_left > 0) begin
      calm_left--;
      quiet_all();
      refresh = calm_refresh;
    end
  endtask

  // With framed_wait set, the framing is cleared with the link and rises
  // up to framed_wait cycles after it returns. The draws take a seed of
  // their own.
  int framed_seed = 1;
  int framed_left;

  task automatic partner_down();
    logic half;
    active = 0;
    if (framed_wait > 0) begin
      rx_framed   = 0;
      framed_left = {$random(framed_seed)} % (framed_wait + 1);
    end
    p_state = P_DOWN;
    p_wait = $urandom_range(2, 40);
    rx_idle_flit = 0;
    exit_comma = 0;
    exit_framed = 0;
    exit_marker = 0;
    exit_offset_err = 0;
    if ($urandom_range(2) == 0) begin
      rx_map  = pick_map($urandom_range(5), half);
      rx_half = half;
    end
    if ($urandom_range(3) == 0) partner_blocks = pm_exit_t'($urandom_range(2, 15));
  endtask

  // Partner transmitter, PHY and aligner as seen by the receiver
  task automatic random_rx_inputs();
    phy_mask_t lanes;
    lanes           = map_lanes(rx_map, rx_half);
    rx_idle_flit    = 0;
    exit_comma      = 0;
    exit_framed     = 0;
    exit_marker     = 0;
    exit_offset_err = 0;
    if (p_wait > 0) p_wait--;
    case (p_state)
      P_LINK: begin
        rx_valid         = '1;
        phy_rx_elec_idle = '0;
        if ($urandom_range(idle_rate) == 0 && calm_left == 0) begin
          p_state = P_GOING;
          p_wait = $urandom_range(8, 14);
          p_fate = $urandom_range(9);
          rx_idle_flit = (p_fate != 0);
          for (int l = 0; l < NUM_PHY_LANES; l++) p_skew[l] = $urandom_range(3);
        end else if ($urandom_range(idle_rate * 2) == 0 && calm_left == 0) begin
          // Short loss of every map lane
          p_state = P_GLITCH;
          p_wait  = $urandom_range(1, PM_INVALID_ENTRY + 1);
        end
      end
      P_GLITCH: begin
        rx_valid = ~lanes;
        if (p_wait == 0) p_state = P_LINK;
      end
      P_GOING: begin
        if (p_wait < 11 || p_fate == 0) rx_valid = '0;
        for (int l = 0; l < NUM_PHY_LANES; l++) if (p_wait <= p_skew[l]) phy_rx_elec_idle[l] = 1;
        if (p_wait == 0) begin
          p_state = P_IDLE;
          p_wait  = $urandom_range(20, 400);
        end
      end
      P_IDLE: begin
        rx_valid = '0;
        if (p_wait == 0) begin
          p_fate = $urandom_range(19);
          for (int l = 0; l < NUM_PHY_LANES; l++) p_skew[l] = $urandom_range(4);
          p_state = P_WAKING;
          p_count = 0;
          p_low_power_off = -1;
          p_marker_in = -1;
        end
      end
      P_WAKING, P_FRAMING: begin
        p_count++;
        for (int l = 0; l < NUM_PHY_LANES; l++) if (p_count > p_skew[l]) phy_rx_elec_idle[l] = 0;
        // Fate 0 and 1: false wake, lanes idle again after a few cycles
        if (p_fate <= 1 && p_count == 6) begin
          phy_rx_elec_idle = '1;
          if (p_fate == 1) exit_comma = 1;
          p_state = P_IDLE;
          p_wait  = $urandom_range(10, 100);
        end
        if (phy_rx_low_power == '0 && p_low_power_off < 0) p_low_power_off = now_cycle();
        if (p_low_power_off >= 0 && now_cycle() - p_low_power_off >= PHY_RX_WAKE) begin
          rx_valid = '1;
          if ((now_cycle() - p_low_power_off) % TBLOCK_WORDS == 0) begin
            exit_comma = 1;
            // Fate 2: never framed, 3: offset error, 4: framed late
            if (p_state == P_WAKING && p_fate > 4 && $urandom_range(2) != 0) begin
              exit_framed = 1;
              p_state     = P_FRAMING;
              p_marker_in = TBLOCK_WORDS * $urandom_range(1, 3);
            end
            if (p_fate == 3 && $urandom_range(2) == 0) exit_offset_err = 1;
            if (p_fate == 4 && now_cycle() - p_low_power_off >= frame_limit(own_blocks) - 30)
              exit_framed = (p_state == P_WAKING);
            if (exit_framed) begin
              p_state     = P_FRAMING;
              p_marker_in = TBLOCK_WORDS * $urandom_range(1, 3);
            end
          end
        end
        if (p_state == P_FRAMING && p_marker_in > 0) begin
          p_marker_in--;
          if (p_marker_in == 0) begin
            exit_marker = 1;
            p_state = P_LINK;
          end
        end
      end
      P_DOWN: begin
        rx_valid         = '1;
        phy_rx_elec_idle = '0;
        p_state          = P_DOWN;
        if (p_wait == 0) begin
          active  = 1;
          p_state = P_LINK;
        end
      end
      default: p_state = P_LINK;
    endcase

    if (active && !rx_framed) begin
      if (framed_left == 0) rx_framed = 1;
      else framed_left--;
    end

    // A failed exit retrains, and the link sometimes leaves on its own
    if (p_state != P_DOWN && (retrain_req || ($urandom_range(6000) == 0 && calm_left == 0)))
      partner_down();
  endtask

  task automatic run_random();
    logic half;
    idle_delay   = 9;
    entry_time   = pm_time_t'($urandom_range(5, 40));
    refresh      = pm_time_t'($urandom_range(30, 250));
    stay         = pm_time_t'($urandom_range(0, 80));
    own_blocks   = pm_exit_t'($urandom_range(2, 6));
    rx_map       = pick_map($urandom_range(5), half);
    refresh_base = refresh;
    rx_half      = half;
    p_state      = P_LINK;
    p_wait       = 0;
    for (int k = 0; k < cycles; k++) begin
      idle_delay = $urandom_range(5, 12);
      flit_wait  = $urandom_range(0, 7);
      calm_start(k);
      random_tx_inputs();
      random_rx_inputs();
      step();
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("cause_rate=%d", cause_rate)) cause_rate = 300;
    if (!$value$plusargs("idle_rate=%d", idle_rate)) idle_rate = 600;
    if (!$value$plusargs("framed_wait=%d", framed_wait)) framed_wait = 0;

    cyc              = 0;
    m_ready          = 0;
    rst_n            = 0;
    active           = 0;
    enable           = 1;
    partner_support  = 1;
    rx_framed        = 1;
    m_framed_held    = 0;
    partner_blocks   = pm_exit_t'(PM_EXIT_DEFAULT);
    own_blocks       = pm_exit_t'(PM_EXIT_DEFAULT);
    entry_time       = pm_time_t'(PM_ENTRY_DEFAULT);
    refresh          = pm_time_t'(PM_REFRESH_DEFAULT);
    stay             = pm_time_t'(PM_STAY_DEFAULT);
    rx_idle_flit     = 0;
    rx_map           = straight_map();
    rx_half          = 0;
    rx_fec           = 1'b0;
    rx_valid         = '1;
    phy_rx_elec_idle = '0;
    exit_comma       = 0;
    exit_framed      = 0;
    exit_marker      = 0;
    exit_offset_err  = 0;
    idle_delay       = 9;
    flit_wait        = 3;
    tx_idle_start    = 0;
    tx_exit_done     = 0;
    start_due        = -1;
    done_due         = -1;
    lanes_idle_last  = 0;
    exit_seen_last   = 0;
    r_done_at        = -1;
    r_low_at         = 0;
    r_state_last     = PM_TX_ACTIVE;
    active_last      = 0;
    t_wake           = -1;
    quiet_all();

    step(4);
    rst_n = 1;
    step(3);
    active = 1;
    step(2);

    case (scenario)
      "entry_conditions":      run_entry_conditions();
      "entry_framed":          run_entry_framed();
      "exit_causes":           run_exit_causes();
      "exit_in_entry":         run_exit_in_entry();
      "min_hold":              run_min_hold();
      "refresh_stay":          run_refresh_stay();
      "rx_invalid":            run_rx_invalid();
      "rx_exit":               run_rx_exit();
      "leave_active":          run_leave_active();
      "limits":                run_limits();
      "hold":                  run_hold();
      "hold_urgent":           run_hold_urgent();
      "refresh_short":         run_refresh_short();
      "refresh_fresh":         run_refresh_fresh();
      "refresh_after_traffic": run_refresh_after_traffic();
      "random":                run_random();
      default:                 fail($sformatf("unknown scenario %s", scenario));
    endcase
    step(5);

    `CHECK(short_holds == 0, ("%0d idle periods shorter than %0d cycles", short_holds, HOLD))
    if (scenario == "random") begin
      `CHECK(
          n_entries > 0 && n_false_wakes > 0 && n_fails > 0 && n_catch_ups > 0 && n_refresh > 0,
          ("random run missed an event: entries %0d false wakes %0d fails %0d catch-ups %0d refreshes %0d", n_entries, n_false_wakes, n_fails, n_catch_ups, n_refresh))
      for (int c = 1; c <= NUM_CAUSES; c++)
        `CHECK(n_exits[c] > 0, ("random run made no exit with cause %0d", c))
      `CHECK(
          n_refresh_full > 0 && n_refresh_capped > 0,
          ("random run missed a refresh exit: %0d of a whole REFRESH above the floor, %0d capped below REFRESH", n_refresh_full, n_refresh_capped))
      if (framed_wait > 0)
        `CHECK(m_framed_held > 0, ("random run never held an entry back for the framing"))
    end

    $display(
        "RESULT entries=%0d exits=%0d/%0d/%0d/%0d/%0d/%0d/%0d refreshes=%0d full=%0d capped=%0d wakes=%0d false_wakes=%0d fails=%0d catch_ups=%0d tx_idle_cycles=%0d checks=%0d",
        n_entries, n_exits[1], n_exits[2], n_exits[3], n_exits[4], n_exits[5], n_exits[6],
        n_exits[7], n_refresh, n_refresh_full, n_refresh_capped, n_wakes, n_false_wakes, n_fails,
        n_catch_ups, n_tx_idle_cycles, check_count);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", error_count);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
