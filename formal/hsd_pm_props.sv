// ============================================================================
// hsd_pm_props.sv : idle entry and exit checks of the transmitter
// ============================================================================

module hsd_pm_props
  import hsd_pkg::*;
#(
    parameter int unsigned MIN_HOLD       = PM_MIN_HOLD,
    parameter int unsigned MIN_QUIET      = PM_MIN_QUIET,
    parameter int unsigned REFRESH_BUDGET = PM_REFRESH_BUDGET,
    parameter int unsigned REFRESH_FLOOR  = PM_REFRESH_FLOOR,
    parameter int unsigned BUDGET_W       = $clog2(REFRESH_BUDGET + 1)
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_active,
    input logic                             i_enable,
    input logic                             i_partner_support,
    input logic                             i_rx_framed,
    input pm_exit_t                         i_partner_exit_blocks,
    input pm_time_t                         i_entry_time,
    input pm_time_t                         i_refresh,
    input pm_time_t                         i_stay,
    input logic                             i_sw_exit,
    input logic         [NUM_PROTOCOLS-1:0] i_egr_valid,
    input logic                             i_replay_busy,
    input logic                             i_unacked,
    input logic                             i_flit_busy,
    input logic                             i_own_hold,
    input logic                             i_own_urgent,
    input logic                             i_partner_hold,
    input logic                             i_ack_owed,
    input logic                             i_nak_owed,
    input logic                             i_cred_owed,
    input logic                             i_tx_idle_start,
    input logic                             i_tx_exit_done,
    input logic                             o_tx_idle_req,
    input logic                             o_tx_exit_req,
    input logic                             o_tx_hold,
    input pm_tx_state_e                     tx_state_r,
    input pm_time_t                         tx_timer_r,
    input logic                             sw_pending_r,
    input pm_time_t                         quiet_count_r,
    input pm_time_t                         entry_limit_r,
    input logic         [     BUDGET_W-1:0] budget_r,
    input logic         [     BUDGET_W-1:0] cap_r
);

  logic clear;
  logic in_entry;
  logic in_idle;

  assign clear    = !i_rst_n;
  assign in_entry = (tx_state_r == PM_TX_ENTRY);
  assign in_idle  = (tx_state_r == PM_TX_IDLE);

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // A quiet cycle as the transmitter sees it: nothing to send, nothing
  // unacknowledged or in progress, nothing owed to the partner and no HOLD
  logic quiet;
  logic entry_allowed;

  assign quiet = (i_egr_valid == '0) && !i_replay_busy && !i_unacked && !i_flit_busy &&
                 !i_ack_owed && !i_nak_owed && !i_cred_owed && !i_sw_exit && !i_own_hold &&
                 !i_partner_hold;
  assign entry_allowed = quiet && i_active && i_enable && i_partner_support && i_rx_framed &&
                         (i_entry_time != '0) && (tx_state_r == PM_TX_ACTIVE);

  // Budget count: loaded with the budget less 16 per exit block when the
  // first flit after an exit starts, down by one per cycle to 0, and 0 after
  // a cycle outside the active state. The cap of the idle period is the
  // budget of the entry decision, at least the floor, and the interval is
  // the lower of the cap and REFRESH as it reads now.
  localparam int unsigned BUDGET_TOP = REFRESH_BUDGET - PM_EXIT_MIN * TBLOCK_WORDS;
  localparam int unsigned CAP_TOP = (BUDGET_TOP > REFRESH_FLOOR) ? BUDGET_TOP : REFRESH_FLOOR;

  int unsigned                exit_blocks;
  logic        [BUDGET_W-1:0] budget_ref_r;
  logic        [BUDGET_W-1:0] cap_next;
  logic        [BUDGET_W-1:0] cap_next_d1_r;
  logic        [BUDGET_W-1:0] cap_d1_r;
  logic        [BUDGET_W-1:0] cap_period;
  pm_time_t                   interval;

  assign exit_blocks = (int'(i_partner_exit_blocks) < PM_EXIT_MIN) ? PM_EXIT_MIN :
                       int'(i_partner_exit_blocks);
  assign cap_next = (int'(budget_ref_r) >= REFRESH_FLOOR) ? budget_ref_r : BUDGET_W'(REFRESH_FLOOR);
  assign cap_period = o_tx_idle_req ? cap_next_d1_r : cap_d1_r;
  assign interval = (int'(i_refresh) < int'(cap_period)) ? i_refresh : pm_time_t'(cap_period);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      budget_ref_r  <= '0;
      cap_next_d1_r <= BUDGET_W'(REFRESH_FLOOR);
      cap_d1_r      <= BUDGET_W'(REFRESH_FLOOR);
    end else begin
      if (!i_active) budget_ref_r <= '0;
      else if ((tx_state_r == PM_TX_EXIT) && i_tx_exit_done)
        budget_ref_r <= BUDGET_W'(REFRESH_BUDGET - TBLOCK_WORDS * exit_blocks);
      else if (budget_ref_r != '0) budget_ref_r <= budget_ref_r - 1'b1;
      cap_next_d1_r <= cap_next;
      cap_d1_r      <= cap_period;
    end
  end

  // IDLE cycles before the current one, a software request seen since the
  // entry decision, and the run of IDLE cycles with an exit cause. The own
  // HOLD is a cause only once it is urgent.
  logic         allowed_d1_r;
  logic         framed_d1_r;
  logic         framed_d2_r;
  pm_tx_state_e state_d1_r;
  logic         start_d1_r;
  pm_time_t     idle_count_r;
  logic         sw_owed_r;
  pm_time_t     cause_run_r;
  logic         cause;
  logic         prompt;
  logic         prompt_d1_r;
  logic         cause_d1_r;
  logic         refresh_due;
  logic         other_cause;

  assign refresh_due = (idle_count_r >= interval);
  assign other_cause = (i_egr_valid != '0) || i_replay_busy || i_ack_owed || i_nak_owed ||
                       i_cred_owed || i_sw_exit || sw_owed_r || i_own_urgent || i_partner_hold;
  assign cause = other_cause || refresh_due;
  assign prompt = in_idle && i_active && cause && (idle_count_r >= pm_time_t'(MIN_HOLD - 1));

  always_ff @(posedge i_clk) begin
    if (clear) begin
      allowed_d1_r <= 1'b0;
      framed_d1_r  <= 1'b0;
      framed_d2_r  <= 1'b0;
      state_d1_r   <= PM_TX_ACTIVE;
      start_d1_r   <= 1'b0;
      idle_count_r <= '0;
      sw_owed_r    <= 1'b0;
      cause_run_r  <= '0;
      prompt_d1_r  <= 1'b0;
      cause_d1_r   <= 1'b0;
    end else begin
      allowed_d1_r <= entry_allowed;
      framed_d1_r <= i_rx_framed;
      framed_d2_r <= framed_d1_r;
      state_d1_r <= tx_state_r;
      start_d1_r <= i_tx_idle_start;
      idle_count_r <= !in_idle ? '0 : (idle_count_r == '1) ? idle_count_r : idle_count_r + 1'b1;
      sw_owed_r <= (in_entry || in_idle) && (sw_owed_r || i_sw_exit);
      cause_run_r  <= !(in_idle && i_active && cause) ? '0 :
                      (cause_run_r == '1) ? cause_run_r : cause_run_r + 1'b1;
      prompt_d1_r <= prompt;
      cause_d1_r <= in_idle && i_active && cause;
    end
  end

  // An IDLE cycle with the refresh as the only cause and REFRESH as in the
  // cycle before, with its IDLE count, interval and cap
  pm_time_t                refresh_d1_r;
  logic                    refresh_only_d1_r;
  pm_time_t                count_d1_r;
  pm_time_t                interval_d1_r;
  logic     [BUDGET_W-1:0] cap_exit_d1_r;
  logic     [BUDGET_W-1:0] cap_seen_d1_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      refresh_d1_r      <= '0;
      refresh_only_d1_r <= 1'b0;
      count_d1_r        <= '0;
      interval_d1_r     <= '0;
      cap_exit_d1_r     <= BUDGET_W'(REFRESH_FLOOR);
      cap_seen_d1_r     <= BUDGET_W'(REFRESH_FLOOR);
    end else begin
      refresh_d1_r <= i_refresh;
      refresh_only_d1_r <= in_idle && i_active && refresh_due && !other_cause &&
                           (i_refresh == refresh_d1_r);
      count_d1_r <= idle_count_r;
      interval_d1_r <= interval;
      cap_exit_d1_r <= cap_period;
      cap_seen_d1_r <= cap_r;
    end
  end

  // Entry limit as the design applies it, the runs of cycles with each HOLD
  // clear, and the run of IDLE cycles with the partner's HOLD set
  pm_time_t limit_r;
  pm_time_t limit_d1_r;
  pm_time_t own_clear_r;
  pm_time_t partner_clear_r;
  pm_time_t partner_run_r;
  pm_time_t urgent_run_r;
  pm_time_t plain_run_r;
  logic     plain_hold;

  // Own HOLD set and not urgent, with no other cause in the cycle
  assign plain_hold = i_own_hold && !i_own_urgent && !cause;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      limit_r         <= pm_time_t'(PM_ENTRY_DEFAULT);
      limit_d1_r      <= pm_time_t'(PM_ENTRY_DEFAULT);
      own_clear_r     <= '0;
      partner_clear_r <= '0;
      partner_run_r   <= '0;
      urgent_run_r    <= '0;
      plain_run_r     <= '0;
    end else begin
      limit_r <= (i_entry_time < pm_time_t'(MIN_QUIET)) ? pm_time_t'(MIN_QUIET) : i_entry_time;
      limit_d1_r <= limit_r;
      own_clear_r <= i_own_hold ? '0 : (own_clear_r == '1) ? own_clear_r : own_clear_r + 1'b1;
      partner_clear_r <= i_partner_hold ? '0 :
                         (partner_clear_r == '1) ? partner_clear_r : partner_clear_r + 1'b1;
      partner_run_r <= !(in_idle && i_active && i_partner_hold) ? '0 :
                       (partner_run_r == '1) ? partner_run_r : partner_run_r + 1'b1;
      urgent_run_r <= !(in_idle && i_active && i_own_urgent) ? '0 :
                      (urgent_run_r == '1) ? urgent_run_r : urgent_run_r + 1'b1;
      plain_run_r <= !(in_idle && i_active && plain_hold) ? '0 :
                     (plain_run_r == '1) ? plain_run_r : plain_run_r + 1'b1;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  logic entry_ok;
  logic framed_ok;
  logic enter_ok;
  logic idle_ok;
  logic hold_ok;
  logic bound_ok;
  logic prompt_ok;
  logic min_hold_ok;
  logic own_hold_ok;
  logic partner_entry_ok;
  logic partner_exit_ok;
  logic exit_cause_ok;
  logic urgent_exit_ok;
  logic budget_ok;
  logic cap_ok;
  logic period_ok;
  logic interval_ok;

  // The entry decision is taken only in a quiet cycle, ENTRY starts only
  // with it, and IDLE follows only ENTRY and the idle start
  assign entry_ok = !o_tx_idle_req || allowed_d1_r;
  assign enter_ok = !(in_entry && state_d1_r != PM_TX_ENTRY) ||
                    (o_tx_idle_req && state_d1_r == PM_TX_ACTIVE);
  assign idle_ok = !in_idle || (state_d1_r == PM_TX_IDLE) ||
                   (state_d1_r == PM_TX_ENTRY && start_d1_r);
  assign hold_ok = o_tx_hold == (in_entry || in_idle || (tx_state_r == PM_TX_EXIT));

  // No entry decision before the receiver has framed the partner's flits
  assign framed_ok = !o_tx_idle_req || framed_d1_r;

  // An exit cause ends IDLE within the minimum hold and one cycle, and
  // never before the hold
  assign bound_ok = !(in_idle && i_active && cause) || (cause_run_r < pm_time_t'(MIN_HOLD));
  assign prompt_ok = !prompt_d1_r || (o_tx_exit_req && tx_state_r == PM_TX_EXIT);
  assign min_hold_ok = !o_tx_exit_req || (state_d1_r == PM_TX_IDLE &&
                                          idle_count_r >= pm_time_t'(MIN_HOLD));

  // Either HOLD blocks the entry, and the entry time counts again from its
  // fall. A partner HOLD ends IDLE within the minimum hold.
  assign own_hold_ok = !o_tx_idle_req || (own_clear_r >= limit_d1_r);
  assign partner_entry_ok = !o_tx_idle_req || (partner_clear_r >= limit_d1_r);
  assign partner_exit_ok = !(in_idle && i_active && i_partner_hold) ||
                           (partner_run_r < pm_time_t'(MIN_HOLD));

  // IDLE ends only on a cause of the cycle before, so an own HOLD that is
  // not urgent keeps the transmitter in IDLE. An urgent one ends IDLE within
  // the minimum hold.
  assign exit_cause_ok = !o_tx_exit_req || cause_d1_r;
  assign urgent_exit_ok = !(in_idle && i_active && i_own_urgent) ||
                          (urgent_run_r < pm_time_t'(MIN_HOLD));

  // The budget follows its count without wrapping, and the cap changes
  // only with an entry request and stays between the floor and the largest
  // load
  assign budget_ok = (budget_r == budget_ref_r) && (int'(budget_r) <= BUDGET_TOP);
  assign cap_ok = (o_tx_idle_req || (cap_r == cap_seen_d1_r)) && (int'(cap_r) >= REFRESH_FLOOR) &&
                  (int'(cap_r) <= CAP_TOP);

  // IDLE past the hold ends by the cap and by REFRESH of the cycle before,
  // whatever is written to REFRESH, and an exit by the refresh alone falls
  // exactly at the interval or the end of the hold, unless REFRESH was
  // written in the cycle before
  assign period_ok = !in_idle || (idle_count_r <= pm_time_t'(MIN_HOLD - 1)) ||
                     ((int'(idle_count_r) <= int'(cap_period)) && (idle_count_r <= refresh_d1_r));
  assign interval_ok = !(o_tx_exit_req && refresh_only_d1_r) ||
                       (count_d1_r == ((interval_d1_r > pm_time_t'(MIN_HOLD - 1)) ? interval_d1_r :
                                       pm_time_t'(MIN_HOLD - 1)));

`ifdef FORMAL
  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Timer settings are narrowed so that the base case reaches every state
  always @(*) begin
    if (!started_r) assume (!i_rst_n);
`ifdef PM_NARROW
    assume (i_entry_time < 16'd4);
    assume (i_refresh < 16'd12);
    assume (i_stay < 16'd4);
`endif
  end

  // A new flit in flight, as hsd_tx and hsd_replay report it. A chunk can be
  // taken only when one was offered in the cycle before, because the arbiter
  // grants a cycle ahead, and hsd_tx takes none from the cycle after the
  // entry request to the exit. o_pm_flit_busy follows the flit from the
  // cycle after its first take through its beat 3, and o_pm_unacked counts
  // it from the next cycle until an ack covers it.
  (* anyseq *)logic env_take;
  (* anyseq *)logic env_end;
  (* anyseq *)logic env_ack;
  (* anyseq *)logic env_link_clear;
  logic open_r;
  logic counted_r;
  logic offered_r;

  always_ff @(posedge i_clk) begin
    offered_r <= (i_egr_valid != '0);
    if (env_link_clear) begin
      open_r    <= 1'b0;
      counted_r <= 1'b0;
    end else begin
      open_r    <= !env_end && (open_r || env_take);
      counted_r <= (counted_r && !env_ack) || (env_end && (open_r || env_take));
    end
  end

  always @(*) begin
    if (started_r) begin
      assume (i_flit_busy == open_r);
      assume (!counted_r || i_unacked);
      assume (!env_take || offered_r);
      assume (!env_take || !((in_entry && !o_tx_idle_req) || in_idle ||
                             (tx_state_r == PM_TX_EXIT)));
    end
  end

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================

  always @(posedge i_clk) begin
    if (started_r && !clear) begin
      p_entry_quiet : assert (entry_ok);
      p_entry_framed : assert (framed_ok);
      p_entry_state : assert (enter_ok);
      p_idle_after_entry : assert (idle_ok);
      p_hold : assert (hold_ok);
      p_exit_bound : assert (bound_ok);
      p_exit_prompt : assert (prompt_ok);
      p_min_hold : assert (min_hold_ok);
      p_own_hold_entry : assert (own_hold_ok);
      p_partner_hold_entry : assert (partner_entry_ok);
      p_partner_hold_exit : assert (partner_exit_ok);
      p_exit_cause : assert (exit_cause_ok);
      p_own_urgent_exit : assert (urgent_exit_ok);
      p_flit_acked : assert (!(in_entry || in_idle) || (!open_r && !counted_r));
      p_budget : assert (budget_ok);
      p_cap : assert (cap_ok);
      p_refresh_cap : assert (period_ok);
      p_refresh_interval : assert (interval_ok);
    end
  end

  // The design's timer and software request follow the reference, which
  // lets the induction close
  always @(posedge i_clk) begin
    if (started_r && !clear) begin
      h_idle_timer : assert (!in_idle || tx_timer_r == idle_count_r);
      h_sw_owed : assert (!(in_entry || in_idle) || sw_pending_r == sw_owed_r);
      h_cause_run : assert (!in_idle || cause_run_r <= idle_count_r);
      h_entry_idle : assert (in_idle || idle_count_r == '0 || state_d1_r == PM_TX_IDLE);
      h_run_idle : assert (cause_run_r == '0 || state_d1_r == PM_TX_IDLE);
      h_limit : assert (entry_limit_r == limit_r);
      h_own_run : assert (quiet_count_r <= own_clear_r);
      h_partner_run : assert (quiet_count_r <= partner_clear_r);
      h_partner_idle : assert (partner_run_r <= idle_count_r);
      h_urgent_idle : assert (urgent_run_r <= idle_count_r);
      h_plain_idle : assert (plain_run_r <= idle_count_r);
      h_cause_idle : assert (!cause_d1_r || state_d1_r == PM_TX_IDLE);
      h_quiet_offer : assert (quiet_count_r == '0 || !offered_r);
      h_request_offer : assert (!o_tx_idle_req || !offered_r);
      h_cap : assert (cap_r == cap_period);
    end
  end

`ifdef PM_COVER
  // The bound is reached, and the machine goes round to a second entry
  logic exited_r;

  always_ff @(posedge i_clk) begin
    if (clear) exited_r <= 1'b0;
    else if (o_tx_exit_req) exited_r <= 1'b1;
  end

  always @(posedge i_clk) begin
    if (started_r && !clear) begin
      c_bound : cover (in_idle && i_active && cause && cause_run_r == pm_time_t'(MIN_HOLD - 1));
      c_reentry : cover (o_tx_idle_req && exited_r);
      c_entry_at_framing : cover (o_tx_idle_req && framed_d1_r && !framed_d2_r);
      c_partner_exit :
      cover (in_idle && i_active && i_partner_hold && partner_run_r == pm_time_t'(MIN_HOLD - 1));
      c_urgent_exit :
      cover (in_idle && i_active && i_own_urgent && !i_partner_hold &&
             urgent_run_r == pm_time_t'(MIN_HOLD - 1));
      c_plain_stays : cover (in_idle && i_active && plain_run_r == pm_time_t'(MIN_HOLD + 2));
      c_refresh_whole :
      cover (o_tx_exit_req && refresh_only_d1_r && int'(refresh_d1_r) <= int'(cap_exit_d1_r) &&
             int'(refresh_d1_r) > REFRESH_FLOOR);
      c_refresh_capped :
      cover (o_tx_exit_req && refresh_only_d1_r && int'(refresh_d1_r) > int'(cap_exit_d1_r) &&
             int'(cap_exit_d1_r) > REFRESH_FLOOR);
      c_refresh_floor :
      cover (o_tx_exit_req && refresh_only_d1_r && int'(refresh_d1_r) > int'(cap_exit_d1_r) &&
             int'(cap_exit_d1_r) == REFRESH_FLOOR);
    end
  end
`endif
`else
  // ==========================================================================
  // Properties for simulation
  // ==========================================================================

  a_entry_quiet :
  assert property (@(posedge i_clk) disable iff (clear) entry_ok)
  else $error("hsd_pm_props: entry decision in a cycle that was not quiet");
  a_entry_framed :
  assert property (@(posedge i_clk) disable iff (clear) framed_ok)
  else $error("hsd_pm_props: entry decision before the receiver framed the partner's flits");
  a_entry_state :
  assert property (@(posedge i_clk) disable iff (clear) enter_ok)
  else $error("hsd_pm_props: ENTRY without the entry request");
  a_idle_after_entry :
  assert property (@(posedge i_clk) disable iff (clear) idle_ok)
  else $error("hsd_pm_props: IDLE without ENTRY and the idle start");
  a_hold :
  assert property (@(posedge i_clk) disable iff (clear) hold_ok)
  else $error("hsd_pm_props: hold %0b in state %s", o_tx_hold, tx_state_r.name());
  a_exit_bound :
  assert property (@(posedge i_clk) disable iff (clear) bound_ok)
  else $error("hsd_pm_props: exit cause held %0d cycles in IDLE", cause_run_r);
  a_exit_prompt :
  assert property (@(posedge i_clk) disable iff (clear) prompt_ok)
  else $error("hsd_pm_props: no exit after the hold with a cause");
  a_min_hold :
  assert property (@(posedge i_clk) disable iff (clear) min_hold_ok)
  else $error("hsd_pm_props: exit after %0d IDLE cycles", idle_count_r);
  a_own_hold_entry :
  assert property (@(posedge i_clk) disable iff (clear) own_hold_ok)
  else $error("hsd_pm_props: entry %0d cycles after own HOLD", own_clear_r);
  a_partner_hold_entry :
  assert property (@(posedge i_clk) disable iff (clear) partner_entry_ok)
  else $error("hsd_pm_props: entry %0d cycles after the partner's HOLD", partner_clear_r);
  a_partner_hold_exit :
  assert property (@(posedge i_clk) disable iff (clear) partner_exit_ok)
  else $error("hsd_pm_props: partner HOLD held %0d cycles in IDLE", partner_run_r);
  a_exit_cause :
  assert property (@(posedge i_clk) disable iff (clear) exit_cause_ok)
  else $error("hsd_pm_props: exit from IDLE without a cause");
  a_own_urgent_exit :
  assert property (@(posedge i_clk) disable iff (clear) urgent_exit_ok)
  else $error("hsd_pm_props: urgent own HOLD held %0d cycles in IDLE", urgent_run_r);
  a_budget :
  assert property (@(posedge i_clk) disable iff (clear) budget_ok)
  else $error("hsd_pm_props: budget %0d, expected %0d", budget_r, budget_ref_r);
  a_cap :
  assert property (@(posedge i_clk) disable iff (clear) cap_ok)
  else $error("hsd_pm_props: refresh cap %0d, %0d before", cap_r, cap_seen_d1_r);
  a_refresh_cap :
  assert property (@(posedge i_clk) disable iff (clear) period_ok)
  else $error("hsd_pm_props: idle period held %0d cycles, cap %0d", idle_count_r, cap_period);
  a_refresh_interval :
  assert property (@(posedge i_clk) disable iff (clear) interval_ok)
  else
    $error("hsd_pm_props: refresh exit after %0d cycles, interval %0d", count_d1_r, interval_d1_r);
`endif

endmodule

bind hsd_pm hsd_pm_props #(
    .MIN_HOLD      (MIN_HOLD),
    .MIN_QUIET     (MIN_QUIET),
    .REFRESH_BUDGET(REFRESH_BUDGET),
    .REFRESH_FLOOR (REFRESH_FLOOR)
) u_props (.*);
