// ============================================================================
// hsd_pm.sv : low-power idle state machines of both directions
// ============================================================================

module hsd_pm
  import hsd_pkg::*;
#(
    parameter int unsigned NUM_MODULES    = 1,
    parameter int unsigned MIN_HOLD       = PM_MIN_HOLD,
    parameter int unsigned MIN_QUIET      = PM_MIN_QUIET,
    parameter int unsigned INVALID_ENTRY  = PM_INVALID_ENTRY,
    parameter int unsigned FRAME_MARGIN   = PM_FRAME_MARGIN,
    parameter int unsigned REFRESH_BUDGET = PM_REFRESH_BUDGET,
    parameter int unsigned REFRESH_FLOOR  = PM_REFRESH_FLOOR
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_active,
    input  logic                               i_enable,
    input  logic                               i_partner_support,
    input  logic                               i_rx_framed,
    input  pm_exit_t                           i_partner_exit_blocks,
    input  pm_exit_t                           i_own_exit_blocks,
    input  pm_time_t                           i_entry_time,
    input  pm_time_t                           i_refresh,
    input  pm_time_t                           i_stay,
    input  logic                               i_sw_exit,
    input  logic           [NUM_PROTOCOLS-1:0] i_egr_valid,
    input  logic                               i_replay_busy,
    input  logic                               i_unacked,
    input  logic                               i_flit_busy,
    input  logic                               i_own_hold,
    input  logic                               i_own_urgent,
    input  logic                               i_partner_hold,
    input  logic                               i_ack_owed,
    input  logic                               i_nak_owed,
    input  logic                               i_cred_owed,
    output logic                               o_tx_idle_req,
    input  logic                               i_tx_idle_start,
    output logic                               o_tx_exit_req,
    input  logic                               i_tx_exit_done,
    output logic                               o_tx_hold,
    input  logic                               i_rx_idle_flit,
    input  lane_map_t      [  NUM_MODULES-1:0] i_rx_map,
    input  logic                               i_rx_half,
    input  logic                               i_rx_fec,
    input  lane_idx_t      [  NUM_MODULES-1:0] i_rx_parity_lane,
    input  phy_mask_t      [  NUM_MODULES-1:0] i_rx_valid,
    input  phy_mask_t      [  NUM_MODULES-1:0] i_phy_rx_elec_idle,
    output phy_mask_t      [  NUM_MODULES-1:0] o_phy_rx_low_power,
    output phy_mask_t      [  NUM_MODULES-1:0] o_rx_lanes,
    output logic                               o_rx_idle,
    output logic                               o_rx_gate,
    output logic                               o_rx_wake,
    input  logic                               i_exit_comma,
    input  logic                               i_exit_framed,
    input  logic                               i_exit_marker,
    input  logic                               i_exit_offset_err,
    output logic                               o_dll_catch_up,
    output logic                               o_retrain_req,
    output pm_tx_state_e                       o_tx_state,
    output pm_rx_state_e                       o_rx_state,
    output pm_exit_cause_e                     o_exit_cause,
    output logic                               o_evt_entry,
    output logic                               o_evt_exit,
    output logic                               o_evt_refresh,
    output logic                               o_evt_false_wake,
    output logic                               o_evt_exit_fail
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned HOLD_LAST = MIN_HOLD - 1;
  localparam int unsigned INVALID_W = $clog2(INVALID_ENTRY);
  localparam int unsigned BLOCK_SH = $clog2(TBLOCK_WORDS);
  localparam int unsigned FRAME_MAX = ((1 << PM_EXIT_W) - 1) * TBLOCK_WORDS + FRAME_MARGIN;
  localparam int unsigned FRAME_W = $clog2(FRAME_MAX + 1);

  localparam int unsigned NUM_LINK_LANES = NUM_MODULES * NUM_PHY_LANES;
  localparam int unsigned BUDGET_W = $clog2(REFRESH_BUDGET + 1);
  localparam int unsigned BUDGET_TOP = REFRESH_BUDGET - PM_EXIT_MIN * TBLOCK_WORDS;
  localparam int unsigned CAP_TOP = (BUDGET_TOP > REFRESH_FLOOR) ? BUDGET_TOP : REFRESH_FLOOR;

  typedef logic [INVALID_W-1:0] invalid_count_t;
  typedef logic [BUDGET_W-1:0] budget_t;
  typedef logic [NUM_LINK_LANES-1:0] link_mask_t;
  typedef logic [FRAME_W-1:0] frame_time_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  // Transmit machine
  pm_tx_state_e   tx_state_r;
  pm_tx_state_e   tx_state_nxt;
  pm_time_t       quiet_count_r;
  pm_time_t       quiet_count_nxt;
  pm_time_t       tx_timer_r;
  pm_time_t       tx_timer_nxt;
  logic           sw_pending_r;
  logic           sw_pending_nxt;
  logic           chunk_ready;
  logic           quiet;
  logic           entry_due;
  pm_time_t       entry_limit_r;
  pm_time_t       entry_limit_nxt;
  logic           entry_go;
  logic           hold_done;
  logic           stay_done;
  logic           exit_go;
  pm_exit_cause_e cause;
  logic           refresh_alone;

  // Refresh interval
  pm_exit_t       partner_blocks;
  budget_t        budget_load;
  logic           budget_go;
  budget_t        budget_r;
  budget_t        budget_nxt;
  budget_t        cap_r;
  budget_t        cap_nxt;

  // Exit causes
  logic           cause_chunk;
  logic           cause_replay;
  logic           cause_ack_nak;
  logic           cause_credit;
  logic           cause_refresh;
  logic           cause_software;
  logic           cause_hold;
  logic           cause_any;

  // Transmit outputs
  logic           idle_req_r;
  logic           exit_req_r;
  logic           tx_hold_r;
  logic           tx_hold_nxt;
  pm_exit_cause_e exit_cause_r;
  logic           evt_refresh_r;

  // Receive machine
  pm_rx_state_e   rx_state_r;
  pm_rx_state_e   rx_state_nxt;
  link_mask_t     rx_valid;
  link_mask_t     elec_idle;
  link_mask_t     lanes_r;
  link_mask_t     lanes_nxt;
  invalid_count_t invalid_count_r;
  invalid_count_t invalid_count_nxt;
  link_mask_t     seen_r;
  link_mask_t     seen_nxt;
  logic           comma_seen_r;
  logic           comma_seen_nxt;
  frame_time_t    frame_timer_r;
  frame_time_t    frame_timer_nxt;
  logic           failed_r;
  logic           failed_nxt;
  pm_exit_t       own_blocks;
  frame_time_t    frame_limit;
  logic           none_valid;
  logic           invalid_due;
  logic           all_seen;
  logic           any_driven;
  logic           all_idle;
  logic           rx_entry_go;
  logic           wake_go;
  logic           false_wake_go;
  logic           frame_go;
  logic           marker_go;
  logic           frame_timeout;
  logic           fail_go;

  // Receive outputs
  link_mask_t     low_power_r;
  logic           rx_idle_r;
  logic           rx_gate_r;
  logic           rx_wake_r;
  logic           catch_up_r;
  logic           retrain_r;
  logic           false_wake_r;

  // ==========================================================================
  // Transmit machine
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Quiet cycles and entry count
  // --------------------------------------------------------------------------
  assign chunk_ready = |i_egr_valid;
  assign quiet = !chunk_ready && !i_replay_busy && !i_unacked && !i_flit_busy && !i_ack_owed &&
                 !i_nak_owed && !i_cred_owed && !i_sw_exit && !sw_pending_r && !i_own_hold &&
                 !i_partner_hold;

  // Shortest entry time
  assign entry_due = ({1'b0, quiet_count_r} + (PM_TIME_W + 1)'(1)) >= {1'b0, entry_limit_r};
  assign entry_go = i_active && (tx_state_r == PM_TX_ACTIVE) && i_enable && i_partner_support &&
                    i_rx_framed && (i_entry_time != '0) && quiet && entry_due;

  assign entry_limit_nxt = (i_entry_time < pm_time_t'(MIN_QUIET)) ? pm_time_t'(MIN_QUIET) :
                           i_entry_time;

  always_comb begin
    quiet_count_nxt = '0;
    if (i_active && quiet && ((tx_state_r == PM_TX_ACTIVE) || (tx_state_r == PM_TX_STAY))) begin
      quiet_count_nxt = (quiet_count_r == '1) ? quiet_count_r : quiet_count_r + PM_TIME_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Refresh cap
  // --------------------------------------------------------------------------
  // The partner's receiver runs its catch-up update right after every exit
  // of this transmitter. The budget counts down from the first flit after
  // the exit, and the entry decision latches it as the cap of the idle
  // period, never below the floor. REFRESH is read live, so the cap alone
  // keeps a write of REFRESH in IDLE from lengthening the period.
  assign partner_blocks = (i_partner_exit_blocks < pm_exit_t'(PM_EXIT_MIN)) ?
                          pm_exit_t'(PM_EXIT_MIN) : i_partner_exit_blocks;
  assign budget_load = budget_t'(REFRESH_BUDGET) - (budget_t'(partner_blocks) << BLOCK_SH);
  assign budget_go = (tx_state_r == PM_TX_EXIT) && i_tx_exit_done;

  always_comb begin
    budget_nxt = (budget_r == '0) ? budget_r : budget_r - budget_t'(1);
    if (budget_go) budget_nxt = budget_load;
    if (!i_active) budget_nxt = '0;
  end

  always_comb begin
    cap_nxt = cap_r;
    if (entry_go) begin
      cap_nxt = (budget_r >= budget_t'(REFRESH_FLOOR)) ? budget_r : budget_t'(REFRESH_FLOOR);
    end
  end

  // --------------------------------------------------------------------------
  // Exit causes
  // --------------------------------------------------------------------------
  // The own HOLD blocks an entry as soon as it is set, but takes IDLE out
  // only once it is urgent. A single move waits for the partner's next exit.
  assign cause_chunk = chunk_ready;
  assign cause_replay = i_replay_busy;
  assign cause_ack_nak = i_ack_owed || i_nak_owed;
  assign cause_credit = i_cred_owed;
  assign cause_refresh = (tx_timer_r >= i_refresh) || (tx_timer_r >= PM_TIME_W'(cap_r));
  assign cause_software = sw_pending_r || i_sw_exit;
  assign cause_hold = i_own_urgent || i_partner_hold;
  assign cause_any = cause_chunk || cause_replay || cause_ack_nak || cause_credit ||
                     cause_refresh || cause_software || cause_hold;

  always_comb begin
    if (cause_chunk) cause = PX_CHUNK;
    else if (cause_replay) cause = PX_REPLAY;
    else if (cause_ack_nak) cause = PX_ACK_NAK;
    else if (cause_credit) cause = PX_CREDIT;
    else if (cause_refresh) cause = PX_REFRESH;
    else if (cause_software) cause = PX_SOFTWARE;
    else cause = PX_HOLD;
  end

  assign refresh_alone = cause_refresh && !cause_chunk && !cause_replay && !cause_ack_nak &&
                         !cause_credit && !cause_software && !cause_hold;

  // The timer counts from 0 in the first cycle of IDLE or STAY
  assign hold_done = (tx_timer_r >= PM_TIME_W'(HOLD_LAST));
  assign exit_go = i_active && (tx_state_r == PM_TX_IDLE) && hold_done && cause_any;
  assign stay_done = ({1'b0, tx_timer_r} + (PM_TIME_W + 1)'(1)) >= {1'b0, i_stay};

  // A software request during the entry or the idle period is kept until
  // the exit. Elsewhere it only breaks the quiet run.
  always_comb begin
    sw_pending_nxt = sw_pending_r;
    if ((tx_state_r == PM_TX_ENTRY) || (tx_state_r == PM_TX_IDLE)) begin
      sw_pending_nxt = sw_pending_r || i_sw_exit;
    end
    if (exit_go || !i_active) sw_pending_nxt = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Transmit state
  // --------------------------------------------------------------------------
  always_comb begin
    tx_state_nxt = tx_state_r;
    case (tx_state_r)
      PM_TX_ACTIVE: if (entry_go) tx_state_nxt = PM_TX_ENTRY;
      PM_TX_ENTRY:  if (i_tx_idle_start) tx_state_nxt = PM_TX_IDLE;
      PM_TX_IDLE:   if (exit_go) tx_state_nxt = PM_TX_EXIT;
      PM_TX_EXIT: begin
        if (i_tx_exit_done) tx_state_nxt = (i_stay == '0) ? PM_TX_ACTIVE : PM_TX_STAY;
      end
      PM_TX_STAY:   if (stay_done) tx_state_nxt = PM_TX_ACTIVE;
      default:      tx_state_nxt = PM_TX_ACTIVE;
    endcase
    if (!i_active) tx_state_nxt = PM_TX_ACTIVE;
  end

  always_comb begin
    tx_timer_nxt = '0;
    if ((tx_state_nxt == tx_state_r) && (tx_state_r != PM_TX_ACTIVE)) begin
      tx_timer_nxt = (tx_timer_r == '1) ? tx_timer_r : tx_timer_r + PM_TIME_W'(1);
    end
  end

  assign tx_hold_nxt = (tx_state_nxt == PM_TX_ENTRY) || (tx_state_nxt == PM_TX_IDLE) ||
                       (tx_state_nxt == PM_TX_EXIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_state_r    <= PM_TX_ACTIVE;
      entry_limit_r <= pm_time_t'(PM_ENTRY_DEFAULT);
      quiet_count_r <= '0;
      tx_timer_r    <= '0;
      sw_pending_r  <= 1'b0;
      budget_r      <= '0;
      cap_r         <= budget_t'(REFRESH_FLOOR);
      idle_req_r    <= 1'b0;
      exit_req_r    <= 1'b0;
      tx_hold_r     <= 1'b0;
      exit_cause_r  <= PX_NONE;
      evt_refresh_r <= 1'b0;
    end else begin
      tx_state_r    <= tx_state_nxt;
      entry_limit_r <= entry_limit_nxt;
      quiet_count_r <= quiet_count_nxt;
      tx_timer_r    <= tx_timer_nxt;
      sw_pending_r  <= sw_pending_nxt;
      budget_r      <= budget_nxt;
      cap_r         <= cap_nxt;
      idle_req_r    <= entry_go;
      exit_req_r    <= exit_go;
      tx_hold_r     <= tx_hold_nxt;
      evt_refresh_r <= exit_go && refresh_alone;
      if (exit_go) exit_cause_r <= cause;
    end
  end

  // ==========================================================================
  // Receive machine
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Lanes of the receive map
  // --------------------------------------------------------------------------
  // Each module maps onto its own 18 lanes, and an unused module holds the
  // unmapped code in every entry, so it adds no lane.
  always_comb begin
    lanes_nxt = '0;
    for (int m = 0; m < NUM_MODULES; m++) begin
      for (int i = 0; i < NUM_DATA_LANES; i++) begin
        for (int p = 0; p < NUM_PHY_LANES; p++) begin
          if ((!i_rx_half || (i < NUM_HALF_LANES)) && (i_rx_map[m][i] == LANE_IDX_W'(p))) begin
            lanes_nxt[m*NUM_PHY_LANES+p] = 1'b1;
          end
        end
      end
      for (int p = 0; p < NUM_PHY_LANES; p++) begin
        if (i_rx_fec && (i_rx_parity_lane[m] == LANE_IDX_W'(p))) begin
          lanes_nxt[m*NUM_PHY_LANES+p] = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane conditions
  // --------------------------------------------------------------------------
  assign rx_valid = i_rx_valid;
  assign elec_idle = i_phy_rx_elec_idle;

  assign none_valid = ((rx_valid & lanes_r) == '0);
  assign invalid_due = (invalid_count_r >= invalid_count_t'(INVALID_ENTRY - 1));
  assign all_seen = ((seen_r & lanes_r) == lanes_r);
  assign any_driven = ((~elec_idle & lanes_r) != '0);
  assign all_idle = ((elec_idle & lanes_r) == lanes_r);

  always_comb begin
    invalid_count_nxt = '0;
    if (i_active && (rx_state_r == PM_RX_ACTIVE) && none_valid) begin
      invalid_count_nxt = invalid_due ? invalid_count_r : invalid_count_r + invalid_count_t'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Exit watch
  // --------------------------------------------------------------------------
  assign own_blocks = (i_own_exit_blocks < pm_exit_t'(PM_EXIT_MIN)) ? pm_exit_t'(PM_EXIT_MIN)
                                                                    : i_own_exit_blocks;
  assign frame_limit = (frame_time_t'(own_blocks) << BLOCK_SH) + frame_time_t'(FRAME_MARGIN);

  // A die with idle turned off never takes dead lanes for an idle partner,
  // so lost lock and missed markers still report them.
  assign rx_entry_go = (rx_state_r == PM_RX_ACTIVE) &&
                       (i_rx_idle_flit || (i_enable && none_valid && invalid_due));
  assign wake_go = (rx_state_r == PM_RX_IDLE) && all_seen && any_driven;
  assign false_wake_go = (rx_state_r == PM_RX_WAKE) && !failed_r && all_idle && !comma_seen_r &&
                         !i_exit_comma;
  assign frame_timeout = (frame_timer_r >= frame_limit) && !i_exit_framed;
  assign fail_go = !failed_r && !false_wake_go &&
                   (((rx_state_r == PM_RX_WAKE) && (frame_timeout || i_exit_offset_err)) ||
                    ((rx_state_r == PM_RX_FRAME) && i_exit_offset_err));
  assign frame_go = (rx_state_r == PM_RX_WAKE) && !failed_r && !fail_go && !false_wake_go &&
                    i_exit_framed;
  assign marker_go = (rx_state_r == PM_RX_FRAME) && !failed_r && !fail_go && i_exit_marker;

  // --------------------------------------------------------------------------
  // Receive state
  // --------------------------------------------------------------------------
  // A failed exit holds the state, with the receiver still dropping flits,
  // until the retrain takes the link out of the active state.
  always_comb begin
    rx_state_nxt = rx_state_r;
    if (rx_entry_go) rx_state_nxt = PM_RX_IDLE;
    if (wake_go) rx_state_nxt = PM_RX_WAKE;
    if (false_wake_go) rx_state_nxt = PM_RX_IDLE;
    if (frame_go) rx_state_nxt = PM_RX_FRAME;
    if (marker_go) rx_state_nxt = PM_RX_ACTIVE;
    if (!i_active) rx_state_nxt = PM_RX_ACTIVE;
  end

  always_comb begin
    seen_nxt = '0;
    if (i_active && (rx_state_r == PM_RX_IDLE) && !wake_go) seen_nxt = seen_r | elec_idle;
  end

  always_comb begin
    comma_seen_nxt  = 1'b0;
    frame_timer_nxt = '0;
    if (i_active && (rx_state_r == PM_RX_WAKE) && !false_wake_go && !frame_go) begin
      comma_seen_nxt  = comma_seen_r || i_exit_comma;
      frame_timer_nxt = (frame_timer_r == '1) ? frame_timer_r : frame_timer_r + frame_time_t'(1);
    end
  end

  assign failed_nxt = i_active && (failed_r || fail_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_state_r      <= PM_RX_ACTIVE;
      lanes_r         <= '0;
      invalid_count_r <= '0;
      seen_r          <= '0;
      comma_seen_r    <= 1'b0;
      frame_timer_r   <= '0;
      failed_r        <= 1'b0;
      low_power_r     <= '0;
      rx_idle_r       <= 1'b0;
      rx_gate_r       <= 1'b0;
      rx_wake_r       <= 1'b0;
      catch_up_r      <= 1'b0;
      retrain_r       <= 1'b0;
      false_wake_r    <= 1'b0;
    end else begin
      rx_state_r      <= rx_state_nxt;
      lanes_r         <= lanes_nxt;
      invalid_count_r <= invalid_count_nxt;
      seen_r          <= seen_nxt;
      comma_seen_r    <= comma_seen_nxt;
      frame_timer_r   <= frame_timer_nxt;
      failed_r        <= failed_nxt;
      low_power_r     <= {NUM_LINK_LANES{rx_state_nxt == PM_RX_IDLE}};
      rx_idle_r       <= (rx_state_nxt != PM_RX_ACTIVE);
      rx_gate_r       <= (rx_state_nxt == PM_RX_IDLE);
      rx_wake_r       <= i_active && wake_go;
      catch_up_r      <= i_active && marker_go;
      retrain_r       <= i_active && fail_go;
      false_wake_r    <= i_active && false_wake_go;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_tx_idle_req = idle_req_r;
  assign o_tx_exit_req = exit_req_r;
  assign o_tx_hold = tx_hold_r;
  assign o_tx_state = tx_state_r;
  assign o_exit_cause = exit_cause_r;
  assign o_evt_entry = idle_req_r;
  assign o_evt_exit = exit_req_r;
  assign o_evt_refresh = evt_refresh_r;

  assign o_phy_rx_low_power = low_power_r;
  assign o_rx_lanes = lanes_r;
  assign o_rx_idle = rx_idle_r;
  assign o_rx_gate = rx_gate_r;
  assign o_rx_wake = rx_wake_r;
  assign o_dll_catch_up = catch_up_r;
  assign o_retrain_req = retrain_r;
  assign o_rx_state = rx_state_r;
  assign o_evt_false_wake = false_wake_r;
  assign o_evt_exit_fail = retrain_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Budget load at the longest exit
  if (REFRESH_BUDGET <= ((1 << PM_EXIT_W) - 1) * TBLOCK_WORDS) begin : g_bad_budget
    $error("hsd_pm: REFRESH_BUDGET must exceed the cycles of the longest exit");
  end

`ifndef SYNTHESIS
  // Longest EXIT: the request cycle, the exit blocks, the marker and up to
  // one flit of waiting for the first flit start
  localparam int unsigned EXIT_SLACK = 2 * BEATS_PER_FLIT + 2;

  logic [PM_TIME_W-1:0] exit_bound;
  assign exit_bound = PM_TIME_W'(i_partner_exit_blocks) * PM_TIME_W'(TBLOCK_WORDS) +
                      PM_TIME_W'(EXIT_SLACK);

  a_idle_after_entry :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (tx_state_r == PM_TX_IDLE) |-> ($past(
      tx_state_r
  ) inside {PM_TX_ENTRY, PM_TX_IDLE}))
  else $error("hsd_pm: transmit IDLE without ENTRY");

  a_entry_quiet :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) idle_req_r |-> $past(
      quiet && i_active && i_enable && i_partner_support
  ))
  else $error("hsd_pm: entry decision in a cycle that was not quiet");

  a_entry_framed :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $rose(
      tx_state_r == PM_TX_ENTRY
  ) |-> $past(
      i_rx_framed
  ))
  else $error("hsd_pm: ENTRY before the receiver framed the partner's flits");

  a_hold_states :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    tx_hold_r == (tx_state_r inside {PM_TX_ENTRY, PM_TX_IDLE, PM_TX_EXIT}))
  else $error("hsd_pm: hold does not follow the transmit state");

  a_exit_after_hold :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) exit_req_r |-> ($past(
      tx_timer_r
  ) >= PM_TIME_W'(HOLD_LAST)))
  else $error("hsd_pm: exit before the minimum hold");

  a_exit_length :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_active && (tx_state_r == PM_TX_EXIT) |-> (tx_timer_r <= exit_bound))
  else $error("hsd_pm: exit not done after %0d cycles", exit_bound);

  a_outside_active :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !i_active |=> (tx_state_r == PM_TX_ACTIVE) && (rx_state_r == PM_RX_ACTIVE) &&
                  (low_power_r == '0) && !tx_hold_r && !rx_idle_r)
  else $error("hsd_pm: idle state held outside the active state");

  a_low_power_idle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (low_power_r != '0) |-> (rx_state_r == PM_RX_IDLE) && (low_power_r == '1))
  else $error("hsd_pm: RX low power outside the receive IDLE state");

  a_retrain_from_exit :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    retrain_r |-> (rx_state_r inside {PM_RX_WAKE, PM_RX_FRAME}))
  else $error("hsd_pm: retrain request outside a receive exit");

  a_entry_no_hold :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) idle_req_r |-> $past(
      !i_own_hold && !i_partner_hold && !i_flit_busy
  ))
  else $error("hsd_pm: entry decision with a HOLD set or a flit in progress");

  a_exit_hold_urgent :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    exit_req_r && (exit_cause_r == PX_HOLD) |-> $past(
      i_own_urgent || i_partner_hold
  ))
  else $error("hsd_pm: HOLD exit with neither an urgent own HOLD nor the partner's HOLD");

  logic [NUM_MODULES-1:0] module_unmapped;

  for (genvar m = 0; m < NUM_MODULES; m++) begin : g_module_checks
    assign module_unmapped[m] = (i_rx_map[m] == '1) && (!i_rx_fec || (i_rx_parity_lane[m] == '1));

    a_unused_module :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $past(
        module_unmapped[m]
    ) |-> (lanes_r[m*NUM_PHY_LANES+:NUM_PHY_LANES] == '0))
    else $error("hsd_pm: lanes of unused module %0d in the receive map", m);
  end

  a_one_tx_request :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(idle_req_r && exit_req_r))
  else $error("hsd_pm: entry and exit requested together");

  // Refresh interval of the current idle period, for the checks below
  pm_time_t refresh_interval;
  budget_t  budget_expect;
  assign refresh_interval = (i_refresh < PM_TIME_W'(cap_r)) ? i_refresh : PM_TIME_W'(cap_r);
  assign budget_expect = budget_t'(REFRESH_BUDGET - TBLOCK_WORDS * int'(partner_blocks));

  // A lowered REFRESH ends the period in the cycle of the write, so the
  // timer is held to REFRESH of the cycle before
  a_refresh_cap :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (tx_state_r == PM_TX_IDLE) && (tx_timer_r > PM_TIME_W'(HOLD_LAST)) |->
      (tx_timer_r <= PM_TIME_W'(cap_r)) && (tx_timer_r <= $past(
      i_refresh
  )))
  else $error("hsd_pm: idle period held %0d cycles, cap %0d", tx_timer_r, cap_r);

  // A write of REFRESH can end the interval at once, so the check skips
  // the cycle of a change
  a_refresh_interval :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    exit_go && refresh_alone && $stable(
      i_refresh
  ) |-> (tx_timer_r >= refresh_interval) &&
      ((tx_timer_r == PM_TIME_W'(HOLD_LAST)) || (tx_timer_r == refresh_interval)))
  else $error("hsd_pm: refresh exit after %0d cycles, interval %0d", tx_timer_r, refresh_interval);

  a_cap_at_entry :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !entry_go |=> $stable(cap_r))
  else $error("hsd_pm: refresh cap changed outside an entry decision");

  a_cap_value :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) entry_go |=> (cap_r == (($past(
      budget_r
  ) >= budget_t'(REFRESH_FLOOR)) ? $past(
      budget_r
  ) : budget_t'(REFRESH_FLOOR))))
  else $error("hsd_pm: refresh cap %0d latched from budget %0d", cap_r, $past(budget_r));

  a_cap_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    (cap_r >= budget_t'(REFRESH_FLOOR)) && (cap_r <= budget_t'(CAP_TOP)))
  else $error("hsd_pm: refresh cap %0d out of range", cap_r);

  a_budget_load :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    budget_go && i_active |=> (budget_r == $past(
      budget_expect
  )))
  else $error("hsd_pm: budget %0d after the exit, expected %0d", budget_r, $past(budget_expect));

  a_budget_link :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !i_active |=> (budget_r == '0))
  else $error("hsd_pm: budget %0d after a cycle outside the active state", budget_r);

  a_budget_step :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_active && !budget_go |=> (budget_r == (($past(
      budget_r
  ) == '0) ? '0 : $past(
      budget_r
  ) - budget_t'(1))))
  else $error("hsd_pm: budget went from %0d to %0d", $past(budget_r), budget_r);

  a_budget_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    budget_r <= budget_t'(BUDGET_TOP))
  else $error("hsd_pm: budget %0d above its load", budget_r);
`endif

endmodule
