// ============================================================================
// hsd_tb_tests_idle.svh : low-power idle model, checks and tests
// ============================================================================

// --------------------------------------------------------------------------
// Registers and limits
// --------------------------------------------------------------------------
localparam logic [15:0] IDLE_REG_CTRL = 16'h01E0;
localparam logic [15:0] IDLE_REG_ENTRY = 16'h01E4;
localparam logic [15:0] IDLE_REG_TIMERS = 16'h01E8;
localparam logic [15:0] IDLE_REG_STATUS = 16'h01EC;
localparam logic [15:0] IDLE_REG_SB_CFG = 16'h0014;
localparam logic [15:0] IDLE_REG_PROTO_ERR = 16'h0084;

localparam logic [31:0] IDLE_CTRL_RESET = 32'h0000_0051;
localparam logic [31:0] IDLE_ENTRY_RESET = 32'h0000_0100;
localparam logic [31:0] IDLE_TIMERS_RESET = 32'h0600_1800;
localparam logic [31:0] IDLE_CTRL_OFF = 32'h0000_0050;
localparam logic [31:0] IDLE_CTRL_EXIT = 32'h0000_0100;
localparam logic [31:0] IDLE_SB_CFG_RESET = 32'h0008_1000;

// Sideband timeout of 256 cycles and one resend, so that a request with
// every frame lost is given up within about 1,500 cycles
localparam logic [31:0] IDLE_SB_CFG_SHORT = 32'h0001_0100;

// PM_STATUS fields and values
localparam int IDLE_STATUS_TX_LSB = 0;
localparam int IDLE_STATUS_RX_LSB = 4;
localparam int IDLE_STATUS_CAUSE_LSB = 8;
localparam int IDLE_STATUS_SUPPORT = 12;
localparam int IDLE_STATUS_BLOCKS_LSB = 16;
localparam int IDLE_RETRAIN_IDLE_EXIT = 9;

// Aim kinds of the channel model
localparam int IDLE_AIM_NULL = 2;
localparam int IDLE_AIM_IDLE = 5;

// Counters, in register order
localparam int IDLE_NUM_COUNTERS = 6;
localparam int IDLE_CNT_ENTRIES = 0;
localparam int IDLE_CNT_EXITS = 1;
localparam int IDLE_CNT_REFRESHES = 2;
localparam int IDLE_CNT_FALSE_WAKES = 3;
localparam int IDLE_CNT_EXIT_FAILS = 4;
localparam int IDLE_CNT_TX_CYCLES = 5;

localparam logic [15:0] IDLE_COUNTER_ADDR[IDLE_NUM_COUNTERS] = '{
    16'h01F0,
    16'h01F4,
    16'h01F8,
    16'h01FC,
    16'h0200,
    16'h0204
};

// Targets
localparam int IDLE_EXIT_BOUND = 256;
localparam real IDLE_RESIDENCY_TARGET = 0.75;

// The power outputs are registers, so a period seen at the ports can differ
// from the time in the state by a cycle or two at each end.
localparam int IDLE_PORT_SLACK = 4;

// Electrical idle falls 6 cycles after the exit request of the power unit,
// which is a register, so a hold ends at the port this much later
localparam int IDLE_EXIT_PIPE = 7;

// A cause seen at the ports or on the wire reaches the power unit within
// this many cycles: lane delay, receive pipeline and its registers
localparam int IDLE_CAUSE_PIPE = 64;

// The receiver follows its partner within the lane delay (up to 14 words),
// the detection and wake times and a few cycles of logic.
localparam int IDLE_RX_FOLLOW = 64;

// A late exit is timed on to this limit, so that the figures show it
localparam int IDLE_TIMING_LIMIT = 4 * IDLE_EXIT_BOUND;

// Events this close to a counter read may fall on either side of it
localparam int IDLE_READ_WINDOW = 48;

// A cause that arises just before the entry decision is seen up to this many
// cycles before the first word of the first IDLE flit.
localparam int IDLE_CAUSE_LEAD = 16;

// The link state changes within this many cycles of lanes that leave idle
// without an exit
localparam int IDLE_DEPARTURE_WINDOW = 64;

// A quiet transmitter enters idle within the entry time of its last
// activity, plus this margin for the acks and credit reports that follow it
localparam int IDLE_ENTRY_SLACK = 512;

// An entry decision made before the receiver took a partner's data flit shows
// up to this many cycles after that flit on the far side: receive pipeline,
// the flit under way, transmit pipeline and wire delay at maximum skew.
localparam int IDLE_ACK_FLIGHT = 64;

// Refresh budget. The count holds 7,824 less 16 for each exit block that the
// partner asked for in the cycle after the first flit after an exit starts,
// and falls by one a cycle to 0. The decision caps the idle period at the
// count, or at the floor when the count is below it.
localparam int IDLE_BUDGET_LOAD = 7_824;
localparam int IDLE_BUDGET_PER_BLOCK = 16;
localparam int IDLE_REFRESH_FLOOR = 3_072;
localparam int IDLE_SINCE_EXIT_MAX = 65_535;

// The first IDLE flit and the first flit after an exit take the same path
// from their flit start to the lanes. The IDLE flit starts after the decision
// by the decision register, at most one cycle between the units, and the wait
// for the next flit start, which is at most one flit and a marker. Its first
// word therefore follows the count of cycles since the exit flit by 1 to one
// flit plus 3 cycles.
localparam int IDLE_DECISION_LEAD_MIN = 1;
localparam int IDLE_DECISION_LEAD_EXTRA = 3;

// Waits
localparam int IDLE_ENTRY_LIMIT = 20_000;
localparam int IDLE_SETTLE_CYCLES = 4_000;
localparam int IDLE_DRAIN_CYCLES = 2_000;

// --------------------------------------------------------------------------
// Observer state
// --------------------------------------------------------------------------
// Every figure comes from the die ports, the channel's flit monitor and the
// register reads of the tests.
bit idle_watch;
bit idle_latency_strict;
bit idle_departure_ok;
longint idle_offset;

// Settings written over APB, and those advertised at the last link-up
bit idle_enable[2];
int idle_blocks[2];
int idle_entry_time[2];
int idle_refresh[2];
int idle_stay[2];
bit idle_advertised[2];
int idle_advertised_blocks[2];

// Die state seen by the observer
int unsigned idle_resets[2];
bit idle_link_prev[2];
longint idle_link_rise[2];
longint idle_link_fall[2];
int unsigned idle_departures[2];
bit idle_left_asleep[2];

// Transmit lanes of each die
bit idle_tx_prev[2];
bit idle_tx_partial[2];
longint idle_tx_rise[2];
longint idle_tx_fall[2];
longint idle_tx_edge[2];
bit idle_fall_pending[2];
longint idle_rx_check_at[2];

// Receive samplers of each die
bit idle_rx_prev[2];
bit idle_rx_partial[2];
longint idle_rx_rise[2];
longint idle_rx_fall[2];
longint idle_rx_edge[2];
bit idle_rx_slept[2];
bit idle_rx_early[2];
longint unsigned idle_rx_entries_seen[2];
longint idle_rx_awake_at[2];

// Exit causes: fabric requests and responses taken by each die, and the
// events that rule out an exit by the refresh timer alone
longint idle_ingress_q[2][$];
longint idle_cause[2];
bit idle_window[2];
bit idle_period_cause[2];
longint idle_period_cause_at[2];
bit idle_other_cause[2];
longint idle_last_delivery[2];
longint idle_last_activity[2];
bit idle_late_reported[2];

// Flit monitor per direction
longint unsigned idle_flits_seen[2];
longint unsigned idle_entries_seen[2];
longint unsigned idle_exits_seen[2];
longint unsigned idle_done_seen[2];
longint unsigned idle_breaks_seen[2];
longint unsigned idle_ends_seen[2];
int idle_acked_prev[2];
longint idle_last_ack[2];
longint idle_last_rx_data[2];

// Partner data flits of the last few windows, and the latest older one
typedef struct {
  longint cycle;
  int     seq;
} idle_rx_flit_t;
idle_rx_flit_t idle_rx_recent[2][$];
longint idle_rx_settled[2];
longint idle_last_marker[2];
longint idle_break_due[2];
longint idle_break_at[2];
string idle_break_msg[2];

// Exit latency measurement per direction
bit idle_timing_on[2];
longint idle_timing_cause[2];
longint idle_timing_exit[2];
bit idle_timing_wire_done[2];
bit idle_timing_delivery_done[2];
bit idle_timing_late[2];
int idle_latency_wire[$];
int idle_latency_delivery[$];

// Counts since each die's reset: observed at the ports, and read
longint idle_seen[2][IDLE_NUM_COUNTERS];
longint idle_read[2][IDLE_NUM_COUNTERS];
int idle_expect_fails[2];
longint idle_periods[2];

// Exits by the refresh timer whose die had its own HOLD set at about the same
// time. The HOLD of a transmitter in idle cannot be seen on the wire, so the
// design may have counted each of them as a refresh or not.
longint idle_refresh_unknown[2];

// Exits by the refresh timer with the first other cause seen in the cycles
// just before the exit decision. That cause may have reached the power unit
// on either side of the decision, so the design may have counted each of
// them as a refresh or not.
longint idle_refresh_either[2];

// Refresh interval of each transmitter. The first flit after the last exit
// is taken from the exit marker, -1 after a link-down. At each IDLE flit the
// cap that the decision latched is bounded from the cycles since that flit,
// and every REFRESH value of the idle period is kept with the cycle it was
// written, because the timer reads it live.
typedef struct {
  longint cycle;
  int     value;
} idle_refresh_write_t;

typedef struct {
  longint rise;
  longint held;
  bit     cap_known;
  int     cap_low;
  int     cap_high;
  longint since_low;
  longint since_high;
  int     blocks;
  longint held_low;
  longint held_high;
  bit     refresh_length;
  bit     other_cause;
} idle_period_t;

longint idle_first_flit[2];
bit idle_cap_known[2];
int idle_cap_low[2];
int idle_cap_high[2];
longint idle_since_low[2];
longint idle_since_high[2];
int idle_cap_blocks[2];
idle_refresh_write_t idle_period_refresh[2][$];
idle_period_t idle_period_log[2][$];

function automatic int idle_budget_load(input int blocks);
  return IDLE_BUDGET_LOAD - IDLE_BUDGET_PER_BLOCK * blocks;
endfunction

function automatic int idle_cap(input longint budget);
  if (budget < IDLE_REFRESH_FLOOR) return IDLE_REFRESH_FLOOR;
  return int'(budget);
endfunction

// Electrical idle expected at the port for an exit by the refresh timer
// under a cap: the first cycle of the period in which the count reaches the
// smaller of the cap and the REFRESH value in effect, plus the exit pipe
function automatic longint idle_refresh_held(input int d, input int cap);
  longint first;
  longint next;
  longint expiry;
  int     count;
  count  = idle_period_refresh[d].size();
  expiry = longint'((idle_refresh[d] < cap) ? idle_refresh[d] : cap);
  for (int i = 0; i < count; i++) begin
    int refresh;
    refresh = idle_period_refresh[d][i].value;
    first   = idle_period_refresh[d][i].cycle - idle_tx_rise[d];
    expiry  = longint'((refresh < cap) ? refresh : cap);
    if (expiry < first) expiry = first;
    if (i == count - 1) break;
    next = idle_period_refresh[d][i+1].cycle - idle_tx_rise[d];
    if (expiry < next) break;
  end
  return expiry + IDLE_EXIT_PIPE;
endfunction

// Bounds of the cap that the entry decision of d latched, from the cycles
// since the exit flit and the exit length that the partner asked for
function automatic void idle_choose_cap(input int d, input longint start);
  longint gap;
  int     flit_cycles;
  int     load;
  flit_cycles = (u_channel.mon[d].width == NUM_HALF_LANES) ? 2 * BEATS_PER_FLIT : BEATS_PER_FLIT;
  idle_cap_blocks[d] = idle_expected_blocks(d);
  load = idle_budget_load(idle_cap_blocks[d]);
  if (idle_first_flit[d] < 0 || idle_first_flit[d] <= idle_link_rise[d]) begin
    idle_since_low[d]  = IDLE_SINCE_EXIT_MAX;
    idle_since_high[d] = IDLE_SINCE_EXIT_MAX;
  end else begin
    gap = start - idle_first_flit[d];
    idle_since_high[d] = gap - IDLE_DECISION_LEAD_MIN;
    idle_since_low[d] = gap - flit_cycles - IDLE_DECISION_LEAD_EXTRA;
    if (idle_since_low[d] < 0) idle_since_low[d] = 0;
  end
  idle_cap_known[d] = 1'b1;
  idle_cap_low[d]   = idle_cap(longint'(load) + 1 - idle_since_high[d]);
  idle_cap_high[d]  = idle_cap(longint'(load) + 1 - idle_since_low[d]);
endfunction

// An idle period with no IDLE flit seen may have any cap
function automatic void idle_forget_cap(input int d);
  idle_cap_known[d]  = 1'b0;
  idle_cap_low[d]    = IDLE_REFRESH_FLOOR;
  idle_cap_high[d]   = IDLE_BUDGET_LOAD;
  idle_since_low[d]  = 0;
  idle_since_high[d] = IDLE_SINCE_EXIT_MAX;
  idle_cap_blocks[d] = 0;
endfunction

function automatic string idle_cap_text(input int d);
  if (!idle_cap_known[d]) return "cap unknown, no IDLE flit seen";
  if (idle_since_low[d] == IDLE_SINCE_EXIT_MAX) begin
    return
        $sformatf("cap %0d, no exit since link-up, REFRESH %0d", idle_cap_low[d], idle_refresh[d]);
  end
  return $sformatf(
      "cap %0d to %0d, %0d to %0d cycles since the exit flit, %0d exit blocks, REFRESH %0d",
      idle_cap_low[d],
      idle_cap_high[d],
      idle_since_low[d],
      idle_since_high[d],
      idle_cap_blocks[d],
      idle_refresh[d]
  );
endfunction

// First cause seen in an idle period of transmitter d
function automatic void idle_note_cause(input int d);
  if (!idle_period_cause[d]) idle_period_cause_at[d] = g_cycle;
  idle_period_cause[d] = 1'b1;
endfunction

// A cause first seen after the exit decision, IDLE_EXIT_PIPE cycles before
// electrical idle falls, played no part in the exit. The partner's first
// flits after its own exit can reach the wire in those cycles, well before
// the monitor sees the exit blocks.
function automatic bit idle_cause_by_exit(input int d);
  return idle_period_cause[d] && idle_period_cause_at[d] <= idle_tx_fall[d] - IDLE_EXIT_PIPE;
endfunction

// A refresh exit ends at the port IDLE_EXIT_PIPE cycles after the refresh
// interval under a cap that the decision can have latched. An exit for
// another cause a few cycles before the interval ends is shorter by more than
// the port slack.
function automatic bit idle_refresh_length(input int d);
  longint held;
  longint shortest;
  longint longest;
  held     = idle_tx_fall[d] - idle_tx_rise[d];
  shortest = idle_refresh_held(d, idle_cap_low[d]);
  longest  = idle_refresh_held(d, idle_cap_high[d]);
  return held >= shortest - IDLE_PORT_SLACK && held <= longest + IDLE_PORT_SLACK;
endfunction

// An exit of refresh length that the observer counts as a refresh
function automatic bit idle_refresh_alone(input int d);
  return idle_refresh_length(d) && !idle_cause_by_exit(d);
endfunction

// An exit of refresh length whose first other cause may have reached the
// power unit after the decision
function automatic bit idle_refresh_near(input int d);
  return idle_refresh_length(d) && idle_cause_by_exit(d) &&
      idle_period_cause_at[d] >= idle_tx_fall[d] - IDLE_EXIT_PIPE - IDLE_CAUSE_PIPE;
endfunction

function automatic string idle_counter_name(input int c);
  case (c)
    IDLE_CNT_ENTRIES:     return "PM_ENTRIES";
    IDLE_CNT_EXITS:       return "PM_EXITS";
    IDLE_CNT_REFRESHES:   return "PM_REFRESHES";
    IDLE_CNT_FALSE_WAKES: return "PM_FALSE_WAKES";
    IDLE_CNT_EXIT_FAILS:  return "PM_EXIT_FAILS";
    default:              return "PM_TX_IDLE_CYCLES";
  endcase
endfunction

// Settings of a die after its reset. The port states are left alone: the
// reset is noted an edge before it reaches the die, whose lanes can still be
// idle, and the steps clear them once the die is in reset.
function automatic void idle_defaults(input int d);
  idle_enable[d]          = 1'b1;
  idle_blocks[d]          = int'(IDLE_CTRL_RESET[7:4]);
  idle_entry_time[d]      = int'(IDLE_ENTRY_RESET[15:0]);
  idle_refresh[d]         = int'(IDLE_TIMERS_RESET[15:0]);
  idle_stay[d]            = int'(IDLE_TIMERS_RESET[31:16]);
  idle_tx_partial[d]      = 1'b0;
  idle_rx_partial[d]      = 1'b0;
  idle_fall_pending[d]    = 1'b0;
  idle_rx_early[d]        = 1'b0;
  idle_rx_check_at[d]     = -1;
  idle_rx_awake_at[d]     = -1;
  idle_window[d]          = 1'b0;
  idle_cause[d]           = -1;
  idle_timing_on[d]       = 1'b0;
  idle_periods[d]         = 0;
  idle_departures[d]      = 0;
  idle_refresh_unknown[d] = 0;
  idle_refresh_either[d]  = 0;
  idle_first_flit[d]      = -1;
  idle_forget_cap(d);
  idle_period_refresh[d].delete();
  for (int c = 0; c < IDLE_NUM_COUNTERS; c++) begin
    idle_seen[d][c] = 0;
    idle_read[d][c] = 0;
  end
endfunction

// The observer runs only in the idle tests, which start it from their
// dispatch. It adds no static process to the testbench, so that every other
// test keeps the random seeds of its processes.
function automatic void idle_init();
  for (int d = 0; d < 2; d++) begin
    idle_defaults(d);
    idle_advertised[d]        = 1'b0;
    idle_advertised_blocks[d] = 0;
    idle_resets[d]            = 0;
    idle_link_prev[d]         = 1'b0;
    idle_link_rise[d]         = -1;
    idle_link_fall[d]         = -1;
    idle_tx_rise[d]           = -1;
    idle_tx_fall[d]           = -1;
    idle_tx_edge[d]           = -1;
    idle_rx_rise[d]           = -1;
    idle_rx_fall[d]           = -1;
    idle_rx_edge[d]           = -1;
    idle_rx_entries_seen[d]   = 0;
    idle_last_delivery[d]     = -1;
    idle_last_activity[d]     = 0;
    idle_late_reported[d]     = 1'b0;
    idle_last_ack[d]          = -1;
    idle_last_rx_data[d]      = -1;
    idle_rx_settled[d]        = -1;
    idle_last_marker[d]       = -1;
    idle_break_due[d]         = -1;
    idle_acked_prev[d]        = -1;
    idle_expect_fails[d]      = 0;
    idle_left_asleep[d]       = 1'b0;
    idle_rx_recent[d].delete();
    idle_period_log[d].delete();
  end
endfunction

// A transmitter enters idle only with its own enable, an entry time and the
// partner's support as advertised at the last parameter exchange
function automatic bit idle_allowed(input int d);
  return idle_enable[d] && idle_advertised[1-d] && idle_entry_time[d] != 0;
endfunction

function automatic int idle_expected_blocks(input int d);
  return (idle_advertised_blocks[1-d] < PM_EXIT_MIN) ? PM_EXIT_MIN : idle_advertised_blocks[1-d];
endfunction

// --------------------------------------------------------------------------
// Die ports
// --------------------------------------------------------------------------
function automatic phy_mask_t idle_tx_mask(input int d);
  return (d == 0) ? a_phy_tx_elec_idle : b_phy_tx_elec_idle;
endfunction

function automatic phy_mask_t idle_rx_mask(input int d);
  return (d == 0) ? a_phy_rx_low_power : b_phy_rx_low_power;
endfunction

// A request or response that die d takes from its fabric for the link
function automatic bit idle_ingress(input int d);
  logic taken;
  if (d == 0) begin
    taken = (sub_a.awvalid && sub_a.awready) || (sub_a.wvalid && sub_a.wready) ||
        (sub_a.arvalid && sub_a.arready) || (mgr_a.bvalid && mgr_a.bready) ||
        (mgr_a.rvalid && mgr_a.rready) || msg_a.tx_valid || (st_a.tx_tvalid && st_a.tx_tready);
  end else begin
    taken = (sub_b.awvalid && sub_b.awready) || (sub_b.wvalid && sub_b.wready) ||
        (sub_b.arvalid && sub_b.arready) || (mgr_b.bvalid && mgr_b.bready) ||
        (mgr_b.rvalid && mgr_b.rready) || msg_b.tx_valid || (st_b.tx_tvalid && st_b.tx_tready);
  end
  return taken === 1'b1;
endfunction

// Something that crossed the link leaves die d to its fabric
function automatic bit idle_delivery(input int d);
  logic given;
  if (d == 0) begin
    given = msg_a.rx_valid || (st_a.rx_tvalid && st_a.rx_tready) ||
        (mgr_a.awvalid && mgr_a.awready) || (mgr_a.wvalid && mgr_a.wready) ||
        (mgr_a.arvalid && mgr_a.arready) || (sub_a.bvalid && sub_a.bready) ||
        (sub_a.rvalid && sub_a.rready);
  end else begin
    given = msg_b.rx_valid || (st_b.rx_tvalid && st_b.rx_tready) ||
        (mgr_b.awvalid && mgr_b.awready) || (mgr_b.wvalid && mgr_b.wready) ||
        (mgr_b.arvalid && mgr_b.arready) || (sub_b.bvalid && sub_b.bready) ||
        (sub_b.rvalid && sub_b.rready);
  end
  return given === 1'b1;
endfunction

// Idle settings written by either die, locally or through the window
function automatic void idle_snoop_write(input int d, input logic psel, input logic penable,
                                         input logic pwrite, input logic [15:0] paddr,
                                         input logic [31:0] pwdata, input logic [3:0] pstrb,
                                         input logic pready, input logic pslverr);
  int          target;
  logic [15:0] addr;
  if (!(psel && penable && pwrite && pready === 1'b1 && pslverr === 1'b0)) return;
  target = paddr[15] ? 1 - d : d;
  addr   = paddr & ~REMOTE_WINDOW;
  if (addr >= IDLE_REG_CTRL && addr <= IDLE_REG_TIMERS) idle_last_activity[target] = g_cycle;
  case (addr)
    IDLE_REG_CTRL: begin
      if (pstrb[0]) begin
        idle_enable[target] = pwdata[0];
        idle_blocks[target] = int'(pwdata[7:4]);
      end
      // A software exit is a cause, but brings no data to time
      if (pstrb[1] && pwdata[8] && idle_window[target]) begin
        idle_note_cause(target);
        idle_other_cause[target] = 1'b1;
      end
    end
    IDLE_REG_ENTRY: if (pstrb[1:0] == 2'b11) idle_entry_time[target] = int'(pwdata[15:0]);
    IDLE_REG_TIMERS: begin
      if (pstrb[1:0] == 2'b11) begin
        idle_refresh_write_t write;
        idle_refresh[target] = int'(pwdata[15:0]);
        write.cycle          = g_cycle;
        write.value          = idle_refresh[target];
        if (idle_tx_prev[target]) idle_period_refresh[target].push_back(write);
      end
      if (pstrb[3:2] == 2'b11) idle_stay[target] = int'(pwdata[31:16]);
    end
    default:        ;
  endcase
endfunction

// --------------------------------------------------------------------------
// Transmit lanes
// --------------------------------------------------------------------------
function automatic void idle_tx_step(input int d);
  phy_mask_t mask;
  bit        high;
  mask = idle_tx_mask(d);
  if (!env.st[d].rst_pre || env.st[d].run_edges < 3) begin
    idle_tx_prev[d] = 1'b0;
    return;
  end
  if ($isunknown(mask)) begin
    tb_check(1'b0, $sformatf("die %0d: o_phy_tx_elec_idle reads %b", d, mask));
    return;
  end
  high = (mask != '0);
  if (high && mask != '1 && !idle_tx_partial[d]) begin
    tb_check(1'b0, $sformatf("die %0d: electrical idle on lanes %b only", d, mask));
    idle_tx_partial[d] = 1'b1;
  end
  if (high) idle_seen[d][IDLE_CNT_TX_CYCLES]++;

  if (high && !idle_tx_prev[d]) begin
    idle_refresh_write_t write;
    idle_tx_rise[d] = g_cycle;
    idle_tx_edge[d] = g_cycle;
    write.cycle = g_cycle;
    write.value = idle_refresh[d];
    idle_period_refresh[d].delete();
    idle_period_refresh[d].push_back(write);
    idle_seen[d][IDLE_CNT_ENTRIES]++;
    idle_period_cause[d] = 1'b0;
    idle_other_cause[d]  = 1'b0;
    tb_check(env.st[d].link_up, $sformatf("die %0d: electrical idle outside the active state", d));
    tb_check(idle_allowed(d), $sformatf(
             "die %0d: transmit lanes idle with idle off (enable %0b, partner support %0b, %s %0d)",
             d,
             idle_enable[d],
             idle_advertised[1-d],
             "entry time",
             idle_entry_time[d]
             ));
    tb_check(u_channel.mon_entries[d] != 0, $sformatf(
             "die %0d: electrical idle before any IDLE flit", d));
  end
  if (!high && idle_tx_prev[d]) begin
    idle_tx_fall[d]      = g_cycle;
    idle_tx_edge[d]      = g_cycle;
    idle_fall_pending[d] = 1'b1;
    idle_periods[d]++;
  end
  if (high) idle_late_reported[d] = 1'b0;
  if (!high && !idle_late_reported[d] && env.st[d].link_up && idle_allowed(
          d
      ) && !idle_departure_ok && g_cycle > idle_entry_deadline(
          d
      )) begin
    tb_check(1'b0, $sformatf(
             "die %0d: transmit lanes awake %0d cycles after the last activity, entry time %0d",
             d,
             g_cycle - idle_last_activity[d],
             idle_entry_time[d]
             ));
    idle_late_reported[d] = 1'b1;
  end

  // The partner's receiver sleeps through every idle period
  if (high && idle_tx_prev[d] && g_cycle - idle_tx_rise[d] == IDLE_RX_FOLLOW) begin
    tb_check(idle_rx_prev[1-d] || !env.st[1-d].link_up || idle_departure_ok, $sformatf(
             "die %0d: receiver awake %0d cycles after the partner's lanes went idle",
             1 - d,
             IDLE_RX_FOLLOW
             ));
  end
  if (idle_fall_pending[d] && g_cycle - idle_tx_fall[d] > 2 * PHY_TX_WAKE + IDLE_PORT_SLACK) begin
    tb_check(
        idle_departure_ok || !env.st[d].link_up, $sformatf(
        "die %0d: electrical idle fell at cycle %0d and the monitor saw no exit", d, idle_tx_fall[d]
        ));
    idle_fall_pending[d] = 1'b0;
  end
  idle_tx_prev[d] = high;
endfunction

// Latest cycle for the next entry of a quiet transmitter
function automatic longint idle_entry_deadline(input int d);
  longint deadline;
  deadline = idle_last_activity[d] + idle_entry_time[d];
  if (idle_last_marker[d] + idle_stay[d] > deadline) deadline = idle_last_marker[d] + idle_stay[d];

  // A refresh exit is no activity, but its stay time follows it
  if (idle_tx_fall[d] + idle_stay[d] > deadline) deadline = idle_tx_fall[d] + idle_stay[d];
  if (idle_link_rise[d] + idle_entry_time[d] > deadline) begin
    deadline = idle_link_rise[d] + idle_entry_time[d];
  end
  return deadline + IDLE_ENTRY_SLACK;
endfunction

// --------------------------------------------------------------------------
// Receive samplers
// --------------------------------------------------------------------------
function automatic void idle_rx_step(input int r);
  phy_mask_t mask;
  bit        high;
  int        d;
  d    = 1 - r;
  mask = idle_rx_mask(r);
  if (!env.st[r].rst_pre || env.st[r].run_edges < 3) begin
    idle_rx_prev[r] = 1'b0;
    return;
  end
  if ($isunknown(mask)) begin
    tb_check(1'b0, $sformatf("die %0d: o_phy_rx_low_power reads %b", r, mask));
    return;
  end
  high = (mask != '0);
  if (high && mask != '1 && !idle_rx_partial[r]) begin
    tb_check(1'b0, $sformatf("die %0d: low power on lanes %b only", r, mask));
    idle_rx_partial[r] = 1'b1;
  end

  // Entry after the partner's IDLE flits or idle lanes
  if (high && !idle_rx_prev[r]) begin
    idle_rx_rise[r] = g_cycle;
    idle_rx_edge[r] = g_cycle;
    tb_check(u_channel.mon_entries[d] != idle_rx_entries_seen[r] || idle_tx_prev[d], $sformatf(
             "die %0d: receiver entered idle with neither an IDLE flit nor idle lanes", r));
    idle_rx_entries_seen[r] = u_channel.mon_entries[d];
    if (idle_rx_early[r]) begin
      idle_seen[r][IDLE_CNT_FALSE_WAKES]++;
      idle_rx_early[r] = 1'b0;
    end
    idle_rx_slept[r] = 1'b1;
  end

  // Wake after the partner's wake and detection times
  if (!high && idle_rx_prev[r]) begin
    idle_rx_fall[r] = g_cycle;
    idle_rx_edge[r] = g_cycle;
    if (idle_tx_prev[d]) begin
      idle_rx_early[r] = 1'b1;
    end else if (env.st[r].link_up && !idle_departure_ok) begin
      tb_check(
          g_cycle - idle_tx_fall[d] >= PHY_TX_WAKE + PHY_EI_DETECT &&
                   g_cycle - idle_tx_fall[d] <= IDLE_RX_FOLLOW,
          $sformatf(
          "die %0d: receiver woke %0d cycles after the partner's exit", r, g_cycle - idle_tx_fall[d]
          ));
    end
  end
  if (!idle_tx_prev[d]) idle_rx_early[r] = 1'b0;

  // Awake once the partner's flits follow its exit
  if (idle_rx_awake_at[r] == g_cycle) begin
    tb_check(!high || !env.st[r].link_up || idle_departure_ok, $sformatf(
             "die %0d: receiver still in low power %0d cycles after the partner's exit marker",
             r,
             IDLE_RX_FOLLOW
             ));
    idle_rx_awake_at[r] = -1;
  end
  idle_rx_prev[r] = high;
endfunction

// --------------------------------------------------------------------------
// Flits and exits seen by the monitor
// --------------------------------------------------------------------------
function automatic void idle_entry_seen(input int d);
  longint    start;
  flit_hdr_t hdr;
  int        other;
  bit        quiet;
  longint    rx_due;
  flit_hdr_t partner_hdr;
  other = 1 - d;
  start = u_channel.mon_entry_start[d] + idle_offset;
  hdr   = u_channel.mon_entry_hdr[d];
  quiet = 1'b1;

  idle_choose_cap(d, start);

  // Causes from here to the exit are owed
  idle_window[d] = 1'b1;
  idle_cause[d]  = -1;
  for (int i = 0; i < idle_ingress_q[d].size(); i++) begin
    if (idle_ingress_q[d][i] >= start - IDLE_CAUSE_LEAD) begin
      idle_cause[d] = idle_ingress_q[d][i];
      break;
    end
  end
  idle_rx_slept[other] = 1'b0;

  tb_check(idle_allowed(d), $sformatf("die %0d: IDLE flits with idle off", d));
  if (idle_last_ack[d] >= 0 && start - idle_last_ack[d] < idle_entry_time[d]) begin
    quiet = 1'b0;
    tb_check(1'b0, $sformatf(
             "die %0d: IDLE flit %0d cycles after the last ack of its data, entry time %0d",
             d,
             start - idle_last_ack[d],
             idle_entry_time[d]
             ));
  end

  // A data flit younger than the flight time reached the receiver at or
  // after the decision. It is owed, as any cause after the decision, so it
  // does not count against the entry. The IDLE flit can still acknowledge
  // it, because the transmitter latches the ack a cycle after the decision,
  // when a flit accepted in the decision cycle is already in it.
  rx_due = idle_rx_settled[other];
  partner_hdr = flit_hdr_t'(u_channel.mon_last_flit[other][8*240+:32]);
  if (u_channel.mon_flits[other] != idle_flits_seen[other] && partner_hdr.is_data) begin
    // A partner data flit that ends in this cycle is noted only by the step
    // of its own direction, which can run after this one. It ended after
    // the IDLE flit started, so it too reached the receiver after the decision.
    quiet = 1'b0;
  end
  foreach (idle_rx_recent[other][i]) begin
    if (start - idle_rx_recent[other][i].cycle >= IDLE_ACK_FLIGHT) begin
      rx_due = idle_rx_recent[other][i].cycle;
    end else if (!(hdr.ack_valid && u_channel.seq_diff(
            int'(hdr.ack), idle_rx_recent[other][i].seq
        ) >= 0)) begin
      quiet = 1'b0;
    end
  end
  if (rx_due >= 0 && start - rx_due < idle_entry_time[d]) begin
    quiet = 1'b0;
    tb_check(1'b0, $sformatf(
             "die %0d: IDLE flit %0d cycles after the partner's last data flit, entry time %0d",
             d,
             start - rx_due,
             idle_entry_time[d]
             ));
  end
  tb_check(start - idle_link_rise[d] >= idle_entry_time[d], $sformatf(
           "die %0d: IDLE flit %0d cycles after link-up, entry time %0d",
           d,
           start - idle_link_rise[d],
           idle_entry_time[d]
           ));
  if (idle_last_marker[d] > idle_link_rise[d]) begin
    tb_check(start - idle_last_marker[d] >= idle_stay[d], $sformatf(
             "die %0d: IDLE flit %0d cycles after the last exit marker, stay time %0d",
             d,
             start - idle_last_marker[d],
             idle_stay[d]
             ));
  end

  // Nothing owed: every data flit acknowledged, and the partner's accepted
  // flits acknowledged in the IDLE flit
  if (u_channel.mon[d].seq_known) begin
    tb_check(u_channel.mon[d].acked == ((u_channel.mon[d].next_new - 1) & 255), $sformatf(
             "die %0d: entry with flits %0d to %0d not acknowledged",
             d,
             (u_channel.mon[d].acked + 1) & 255,
             (u_channel.mon[d].next_new - 1) & 255
             ));
  end
  if (quiet && u_channel.mon[other].seq_known) begin
    tb_check(hdr.ack_valid && int'(hdr.ack) == ((u_channel.mon[other].rx_expected - 1) & 255),
             $sformatf(
             "die %0d: IDLE flit acks %0d (valid %0b), the last flit accepted is %0d",
             d,
             hdr.ack,
             hdr.ack_valid,
             (u_channel.mon[other].rx_expected - 1) & 255
             ));
  end
endfunction

function automatic void idle_exit_seen(input int d);
  longint       held;
  idle_period_t period;
  if (!idle_fall_pending[d]) begin
    tb_check(1'b0, $sformatf("die %0d: exit blocks without electrical idle falling", d));
    return;
  end
  idle_fall_pending[d] = 1'b0;
  held                 = idle_tx_fall[d] - idle_tx_rise[d];
  idle_seen[d][IDLE_CNT_EXITS]++;
  tb_check(
      held >= PM_MIN_HOLD, $sformatf(
      "die %0d: exit after %0d cycles of electrical idle, minimum hold %0d", d, held, PM_MIN_HOLD));
  tb_check(held <= idle_refresh_held(d, idle_cap_high[d]) + IDLE_PORT_SLACK, $sformatf(
           "die %0d: electrical idle held for %0d cycles, at most %0d with the exit pipe (%s)",
           d,
           held,
           idle_refresh_held(
               d, idle_cap_high[d]
           ),
           idle_cap_text(
               d
           )
           ));
  if (idle_refresh_alone(d)) idle_seen[d][IDLE_CNT_REFRESHES]++;
  if (idle_refresh_near(d)) idle_refresh_either[d]++;
  period.rise           = idle_tx_rise[d];
  period.held           = held;
  period.cap_known      = idle_cap_known[d];
  period.cap_low        = idle_cap_low[d];
  period.cap_high       = idle_cap_high[d];
  period.since_low      = idle_since_low[d];
  period.since_high     = idle_since_high[d];
  period.blocks         = idle_cap_blocks[d];
  period.held_low       = idle_refresh_held(d, idle_cap_low[d]);
  period.held_high      = idle_refresh_held(d, idle_cap_high[d]);
  period.refresh_length = idle_refresh_length(d);
  period.other_cause    = idle_cause_by_exit(d);
  idle_period_log[d].push_back(period);
  idle_forget_cap(d);
  if (held >= IDLE_RX_FOLLOW) begin
    tb_check(idle_rx_slept[1-d] || idle_departure_ok, $sformatf(
             "die %0d: receiver never entered idle in the partner's idle period", 1 - d));
  end

  // Time the exit from its first fabric cause
  if (idle_cause[d] >= 0 && idle_window[d]) begin
    idle_timing_on[d]            = 1'b1;
    idle_timing_cause[d]         = idle_cause[d];
    idle_timing_exit[d]          = idle_tx_fall[d];
    idle_timing_wire_done[d]     = 1'b0;
    idle_timing_delivery_done[d] = 1'b0;
    idle_timing_late[d]          = 1'b0;
  end
  idle_window[d] = 1'b0;
  idle_cause[d]  = -1;
endfunction

function automatic void idle_exit_done(input int d);
  idle_last_marker[d] = u_channel.mon_exit_marker[d] + idle_offset;
  idle_first_flit[d]  = idle_last_marker[d] + 1;
  tb_check(u_channel.mon_exit_blocks[d] == idle_expected_blocks(d), $sformatf(
           "die %0d: exit of %0d blocks, the partner asked for %0d",
           d,
           u_channel.mon_exit_blocks[d],
           idle_expected_blocks(
               d
           )
           ));
  idle_rx_awake_at[1-d] = idle_last_marker[d] + IDLE_RX_FOLLOW;
endfunction

// Lanes that leave idle without a whole exit are a fault unless the link
// left the active state at about the same time
function automatic void idle_break_seen(input int d);
  idle_fall_pending[d] = 1'b0;
  idle_window[d]       = 1'b0;
  idle_cause[d]        = -1;
  idle_break_at[d]     = u_channel.mon_break_cycle[d] + idle_offset;
  idle_break_msg[d]    = u_channel.mon_break_msg[d];
  idle_break_due[d]    = g_cycle + IDLE_DEPARTURE_WINDOW;
endfunction

function automatic void idle_break_check(input int d);
  bit departed;
  departed = (idle_link_fall[d] >= idle_break_at[d] - IDLE_DEPARTURE_WINDOW) || !env.st[d].rst_pre;
  tb_check(departed, $sformatf(
           "die %0d: %s at cycle %0d with the link active", d, idle_break_msg[d], idle_break_at[d]
           ));
  idle_break_due[d] = -1;
endfunction

// Latency of an exit: from its cause to the first data flit on the wire and
// to the first delivery to the partner's fabric
function automatic void idle_timing_flit(input int d);
  int lat;
  if (!idle_timing_on[d] || idle_timing_wire_done[d]) return;
  lat = int'(g_cycle - idle_timing_cause[d]);
  idle_latency_wire.push_back(lat);
  idle_timing_wire_done[d] = 1'b1;
  if (idle_latency_strict) begin
    tb_check(lat <= IDLE_EXIT_BOUND, $sformatf(
             "die %0d: first data flit %0d cycles after the exit cause, bound %0d",
             d,
             lat,
             IDLE_EXIT_BOUND
             ));
  end
endfunction

function automatic void idle_timing_step(input int d);
  int lat;
  if (!idle_timing_on[d]) return;
  if (!idle_timing_delivery_done[d] && idle_delivery(1 - d)) begin
    lat = int'(g_cycle - idle_timing_cause[d]);
    idle_latency_delivery.push_back(lat);
    idle_timing_delivery_done[d] = 1'b1;
    if (idle_latency_strict) begin
      tb_check(lat <= IDLE_EXIT_BOUND, $sformatf(
               "die %0d: first delivery %0d cycles after the exit cause, bound %0d",
               d,
               lat,
               IDLE_EXIT_BOUND
               ));
    end
  end
  if (!idle_timing_late[d] && g_cycle - idle_timing_cause[d] > IDLE_EXIT_BOUND &&
      !(idle_timing_wire_done[d] && idle_timing_delivery_done[d])) begin
    tb_check(
        !idle_latency_strict, $sformatf(
        "die %0d: exit not through to the partner %0d cycles after its cause", d, IDLE_EXIT_BOUND));
    idle_timing_late[d] = 1'b1;
  end
  if (g_cycle - idle_timing_cause[d] > IDLE_TIMING_LIMIT) idle_timing_on[d] = 1'b0;
  if (idle_timing_wire_done[d] && idle_timing_delivery_done[d]) idle_timing_on[d] = 1'b0;
endfunction

function automatic void idle_rx_note(input int d, input int seq);
  idle_rx_flit_t flit;
  while (idle_rx_recent[d].size() > 0 &&
         g_cycle - idle_rx_recent[d][0].cycle >= 2 * IDLE_ACK_FLIGHT) begin
    idle_rx_settled[d] = idle_rx_recent[d][0].cycle;
    void'(idle_rx_recent[d].pop_front());
  end
  flit.cycle = g_cycle;
  flit.seq   = seq;
  idle_rx_recent[d].push_back(flit);
endfunction

function automatic void idle_monitor_step(input int d);
  flit_hdr_t hdr;
  int        other;
  other = 1 - d;
  if (u_channel.mon_flits[d] != idle_flits_seen[d]) begin
    idle_flits_seen[d] = u_channel.mon_flits[d];
    hdr = flit_hdr_t'(u_channel.mon_last_flit[d][8*240+:32]);
    if (hdr.is_data) idle_last_activity[d] = g_cycle;
    if (hdr.is_data || u_channel.mon_last_hit[d]) idle_last_activity[other] = g_cycle;
    if (hdr.is_data) begin
      if (!u_channel.mon_last_hit[d]) begin
        idle_last_rx_data[d] = g_cycle;
        idle_rx_note(d, int'(hdr.seq));
        if (idle_window[other]) begin
          idle_note_cause(other);
          idle_other_cause[other] = 1'b1;
        end
      end
      idle_timing_flit(d);
    end
    // A flit broken on the wire can leave its receiver owing a NAK
    if (u_channel.mon_last_hit[d] && idle_window[other]) begin
      idle_note_cause(other);
      idle_other_cause[other] = 1'b1;
    end
  end
  if (u_channel.mon[d].seq_known && u_channel.mon[d].acked != idle_acked_prev[d]) begin
    idle_acked_prev[d] = u_channel.mon[d].acked;
    idle_last_ack[d]   = g_cycle;
  end
  if (u_channel.mon_entries[d] != idle_entries_seen[d]) begin
    idle_entries_seen[d] = u_channel.mon_entries[d];
    idle_entry_seen(d);
  end
  if (u_channel.mon_exits[d] != idle_exits_seen[d]) begin
    idle_exits_seen[d] = u_channel.mon_exits[d];
    idle_exit_seen(d);
  end
  if (u_channel.mon_exits_done[d] != idle_done_seen[d]) begin
    idle_done_seen[d] = u_channel.mon_exits_done[d];
    idle_exit_done(d);
  end
  if (u_channel.mon_exit_breaks[d] != idle_breaks_seen[d] ||
      u_channel.mon_idle_ends[d] != idle_ends_seen[d]) begin
    idle_breaks_seen[d] = u_channel.mon_exit_breaks[d];
    idle_ends_seen[d]   = u_channel.mon_idle_ends[d];
    idle_break_seen(d);
  end
  if (idle_break_due[d] >= 0 && g_cycle >= idle_break_due[d]) idle_break_check(d);
endfunction

// --------------------------------------------------------------------------
// Per cycle
// --------------------------------------------------------------------------
function automatic void idle_die_step(input int d);
  // A reset clears the die's counters and settings
  if (env.st[d].resets != idle_resets[d]) begin
    idle_resets[d] = env.st[d].resets;
    idle_defaults(d);
  end

  // Link state: the partner's support is taken at each entry to the active
  // state, and o_link_up holds through idle
  if (env.st[d].link_up && !idle_link_prev[d]) begin
    idle_link_rise[d] = g_cycle;
    idle_last_activity[d] = g_cycle;
    idle_advertised[d] = idle_enable[d];
    idle_advertised_blocks[d] = idle_blocks[d];
    if (!env.st[1-d].link_up) begin
      idle_advertised[1-d] = idle_enable[1-d];
      idle_advertised_blocks[1-d] = idle_blocks[1-d];
    end
  end
  if (!env.st[d].link_up) idle_first_flit[d] = -1;
  if (!env.st[d].link_up && idle_link_prev[d]) begin
    idle_link_fall[d] = g_cycle;
    idle_departures[d]++;
    if (env.st[1-d].link_up && idle_rx_prev[1-d]) idle_left_asleep[1-d] = 1'b1;
    tb_check(
        idle_departure_ok || !(idle_tx_prev[0] || idle_tx_prev[1] || idle_rx_prev[0] ||
                                    idle_rx_prev[1]),
        $sformatf("die %0d: o_link_up fell while a direction was idle", d));
  end
  idle_link_prev[d] = env.st[d].link_up;

  // Fabric causes and deliveries
  while (idle_ingress_q[d].size() > 0 && idle_ingress_q[d][0] < g_cycle - 4 * IDLE_CAUSE_LEAD) begin
    void'(idle_ingress_q[d].pop_front());
  end
  if (idle_ingress(d)) begin
    idle_ingress_q[d].push_back(g_cycle);
    idle_last_activity[d] = g_cycle;
    if (idle_window[d]) begin
      idle_note_cause(d);
      idle_other_cause[d] = 1'b1;
      if (idle_cause[d] < 0) idle_cause[d] = g_cycle;
    end
  end
  if (idle_delivery(d)) begin
    idle_last_delivery[d] = g_cycle;
    idle_last_activity[d] = g_cycle;
    if (idle_window[d]) begin
      idle_note_cause(d);
      idle_other_cause[d] = 1'b1;
    end
  end
endfunction

task automatic idle_observer();
  forever begin
    @(negedge clk);
    if (env == null) continue;
    idle_offset = g_cycle - longint'(u_channel.cycle);
    idle_snoop_write(0, apb_a.psel, apb_a.penable, apb_a.pwrite, apb_a.paddr, apb_a.pwdata,
                     apb_a.pstrb, apb_a.pready, apb_a.pslverr);
    idle_snoop_write(1, apb_b.psel, apb_b.penable, apb_b.pwrite, apb_b.paddr, apb_b.pwdata,
                     apb_b.pstrb, apb_b.pready, apb_b.pslverr);
    for (int d = 0; d < 2; d++) idle_die_step(d);
    for (int d = 0; d < 2; d++) idle_tx_step(d);
    for (int d = 0; d < 2; d++) idle_rx_step(d);
    for (int d = 0; d < 2; d++) hold_step(d);
    for (int d = 0; d < 2; d++) idle_monitor_step(d);
    for (int d = 0; d < 2; d++) idle_timing_step(d);
  end
endtask

// --------------------------------------------------------------------------
// Counters
// --------------------------------------------------------------------------
// Reads every idle counter of die d and compares the sums since its reset
// with the events seen at the ports. An event near the read may be counted
// on either side of it, so the comparison waits until the window has passed.
task automatic idle_read_counters(input int d);
  logic        [31:0] data;
  longint             seen       [IDLE_NUM_COUNTERS];
  longint             start;
  longint             diff;
  longint             slack;
  bit                 tx_near;
  bit                 rx_near;
  bit                 tx_high;
  int unsigned        resets;
  int unsigned        departures;
  resets     = env.st[d].resets;
  departures = idle_departures[d];
  start      = g_cycle;
  tx_high    = idle_tx_prev[d];
  for (int c = 0; c < IDLE_NUM_COUNTERS; c++) begin
    read_reg(d, IDLE_COUNTER_ADDR[c], data);
    idle_read[d][c] += longint'(data);
    seen[c] = idle_seen[d][c];
    tx_high = tx_high || idle_tx_prev[d];
  end
  wait_cycles(IDLE_READ_WINDOW);
  if (env.st[d].resets != resets) return;
  tx_near = (idle_tx_edge[d] >= start - IDLE_READ_WINDOW) ||
      (u_channel.mon_entry_start[d] + idle_offset >= start - IDLE_READ_WINDOW);
  rx_near = (idle_rx_edge[d] >= start - IDLE_READ_WINDOW);
  for (int c = 0; c < IDLE_NUM_COUNTERS; c++) begin
    diff = idle_read[d][c] - seen[c];
    case (c)
      IDLE_CNT_ENTRIES: begin
        // An entry decision cut by a retrain never shows at the ports
        tb_check(diff >= (tx_near ? -1 : 0) && diff <= (tx_near ? 1 : 0) + longint'(departures),
                 $sformatf(
                 "die %0d: %s sums to %0d, %0d entries seen",
                 d,
                 idle_counter_name(
                     c
                 ),
                 idle_read[d][c],
                 seen[c]
                 ));
      end
      IDLE_CNT_EXIT_FAILS: begin
        if (idle_expect_fails[d] >= 0) begin
          tb_check(idle_read[d][c] == idle_expect_fails[d], $sformatf(
                   "die %0d: %s sums to %0d, expected %0d",
                   d,
                   idle_counter_name(
                       c
                   ),
                   idle_read[d][c],
                   idle_expect_fails[d]
                   ));
        end
      end
      IDLE_CNT_TX_CYCLES: begin
        slack = tx_near ? IDLE_READ_WINDOW : (tx_high ? IDLE_PORT_SLACK : 0);
        tb_check(diff >= -slack && diff <= slack, $sformatf(
                 "die %0d: %s sums to %0d, %0d cycles of electrical idle seen",
                 d,
                 idle_counter_name(
                     c
                 ),
                 idle_read[d][c],
                 seen[c]
                 ));
      end
      default: begin
        slack = ((c == IDLE_CNT_FALSE_WAKES) ? rx_near : tx_near) ? 1 : 0;
        tb_check(
            diff >= -slack - ((c == IDLE_CNT_REFRESHES) ? idle_refresh_unknown[d] : 0) &&
                     diff <= slack + ((c == IDLE_CNT_REFRESHES) ? idle_refresh_either[d] : 0),
            $sformatf(
            "die %0d: %s sums to %0d, %0d seen at the ports",
            d,
            idle_counter_name(
                c
            ),
            idle_read[d][c],
            seen[c]
            ));
      end
    endcase
  end
endtask

// PM_STATUS of die d
task automatic idle_status(input int d, output int tx_state, output int rx_state, output int cause,
                           output bit support, output int blocks);
  logic [31:0] data;
  read_reg(d, IDLE_REG_STATUS, data);
  tx_state = int'(data[IDLE_STATUS_TX_LSB+:3]);
  rx_state = int'(data[IDLE_STATUS_RX_LSB+:3]);
  cause    = int'(data[IDLE_STATUS_CAUSE_LSB+:3]);
  support  = data[IDLE_STATUS_SUPPORT];
  blocks   = int'(data[IDLE_STATUS_BLOCKS_LSB+:4]);
endtask

task automatic idle_check_cause(input int d, input int expected, input string when);
  int tx_state;
  int rx_state;
  int cause;
  bit support;
  int blocks;
  idle_status(d, tx_state, rx_state, cause, support, blocks);
  tb_check(cause == expected, $sformatf(
           "die %0d: PM_STATUS.EXIT_CAUSE reads %0d %s, expected %0d", d, cause, when, expected));
endtask

// A die whose receiver sleeps when the partner leaves the active state sees
// the partner's lanes wake with null flits and no exit blocks. Its exit fails
// long before the partner's RETRAIN report can cross the sideband, so it
// retrains on its own with IDLE_EXIT.
function automatic retrain_cause_t idle_partner_cause(input int d);
  return idle_left_asleep[d] ? CAUSE_IDLE_EXIT : CAUSE_PARTNER;
endfunction

task automatic idle_write(input int d, input logic [15:0] addr, input logic [31:0] value);
  bit error;
  env.apb[d].write(addr, value, error);
  tb_check(!error, $sformatf("die %0d: APB write of %h to %h ended in PSLVERR", d, value, addr));
endtask

// Settings after reset and the partner's parameters
task automatic idle_check_reset_values(input int d);
  logic [31:0] data;
  int          tx_state;
  int          rx_state;
  int          cause;
  bit          support;
  int          blocks;
  read_reg(d, IDLE_REG_CTRL, data);
  tb_check(data == IDLE_CTRL_RESET, $sformatf("die %0d: PM_CTRL reads %h", d, data));
  read_reg(d, IDLE_REG_ENTRY, data);
  tb_check(data == IDLE_ENTRY_RESET, $sformatf("die %0d: PM_ENTRY reads %h", d, data));
  read_reg(d, IDLE_REG_TIMERS, data);
  tb_check(data == IDLE_TIMERS_RESET, $sformatf("die %0d: PM_TIMERS reads %h", d, data));
  idle_status(d, tx_state, rx_state, cause, support, blocks);
  tb_check(support == idle_advertised[1-d] && blocks == idle_advertised_blocks[1-d], $sformatf(
           "die %0d: PM_STATUS shows partner support %0b and %0d blocks, expected %0b and %0d",
           d,
           support,
           blocks,
           idle_advertised[1-d],
           idle_advertised_blocks[1-d]
           ));
endtask

// --------------------------------------------------------------------------
// Waits
// --------------------------------------------------------------------------
function automatic bit idle_both_asleep();
  return idle_tx_prev[0] && idle_tx_prev[1] && idle_rx_prev[0] && idle_rx_prev[1];
endfunction

// Transmit lanes of die d idle (or awake) for at least hold cycles
task automatic idle_wait_tx(input int d, input bit high, input int hold, input longint limit,
                            output bit reached);
  longint start;
  start = g_cycle;
  do begin
    @(posedge clk);
    reached = (idle_tx_prev[d] == high) &&
        (g_cycle - (high ? idle_tx_rise[d] : idle_tx_fall[d]) >= hold || idle_tx_edge[d] < 0);
  end while (!reached && g_cycle - start < limit);
  tb_check(reached, $sformatf(
           "die %0d: transmit lanes not %s within %0d cycles", d, high ? "idle" : "awake", limit));
endtask

// Both directions idle, with both receivers asleep, past the minimum hold
task automatic idle_wait_both(input longint limit, output bit reached);
  longint start;
  start = g_cycle;
  do begin
    @(posedge clk);
    reached = idle_both_asleep() && g_cycle - idle_tx_rise[0] > 2 * PM_MIN_HOLD &&
        g_cycle - idle_tx_rise[1] > 2 * PM_MIN_HOLD;
  end while (!reached && g_cycle - start < limit);
  tb_check(reached, $sformatf("both directions not idle within %0d cycles", limit));
endtask

// Waits for the next IDLE flit of direction d
task automatic idle_wait_entry(input int d, input longint limit, output bit seen);
  longint unsigned entries;
  longint          start;
  entries = u_channel.mon_entries[d];
  start   = g_cycle;
  while (u_channel.mon_entries[d] == entries && g_cycle - start < limit) @(posedge clk);
  seen = (u_channel.mon_entries[d] != entries);
  tb_check(seen, $sformatf("die %0d: no IDLE flit within %0d cycles", d, limit));
endtask

// Waits for the next exit marker of direction d
task automatic idle_wait_exit_done(input int d, input longint limit, output bit seen);
  longint unsigned done;
  longint          start;
  done  = u_channel.mon_exits_done[d];
  start = g_cycle;
  while (u_channel.mon_exits_done[d] == done && g_cycle - start < limit) @(posedge clk);
  seen = (u_channel.mon_exits_done[d] != done);
  tb_check(seen, $sformatf("die %0d: no exit within %0d cycles", d, limit));
endtask

// --------------------------------------------------------------------------
// Traffic
// --------------------------------------------------------------------------
// One request, message or frame of a random protocol
function automatic void idle_push_one(input int d, input int kind);
  hsd_tb_axi_txn  t;
  hsd_tb_st_frame f;
  case (kind)
    0: env.msg[d].push(2'($urandom_range(3)));
    1: begin
      f = env.stream[d].make();
      env.stream[d].push(f);
    end
    2: begin
      t = env.master[d].make();
      env.master[d].push(t);
    end
    // Single-beat AXI access, write or read
    default: begin
      t = env.master[d].make_shape($urandom_range(1), -1, -1, 0, 0);
      env.master[d].push(t);
    end
  endcase
endfunction

// Bursts of one to four items of every protocol with gaps long enough for
// idle between many of them
task automatic idle_sparse_traffic(input int d, input int unsigned bursts, input int gap_min,
                                   input int gap_max);
  for (int unsigned b = 0; b < bursts && !gen_stop; b++) begin
    wait_cycles($urandom_range(gap_max, gap_min));
    repeat ($urandom_range(4, 1)) idle_push_one(d, $urandom_range(3));
  end
endtask

task automatic idle_drain();
  longint start;
  start = g_cycle;
  while (env.busy() && g_cycle - start < 100_000) @(posedge clk);
  tb_check(!env.busy(), "traffic still pending 100,000 cycles after the last request");
  wait_cycles(IDLE_DRAIN_CYCLES);
endtask

// Fabric that never holds anything back, so that a delivery follows its
// acceptance by a fixed number of cycles
function automatic void idle_fast_fabric();
  cfg.bready_percent   = 100;
  cfg.rready_percent   = 100;
  cfg.slave_ready_pct  = 100;
  cfg.slave_latency    = 4;
  cfg.msg_gap_percent  = 0;
  cfg.msg_return_delay = 2;
  cfg.st_pause_percent = 0;
  cfg.st_ready_pct     = 100;
  cfg.w_first_percent  = 0;
  cfg.aw_lead_max      = 0;
  cfg.error_percent    = 0;
endfunction

// --------------------------------------------------------------------------
// Reports
// --------------------------------------------------------------------------
function automatic void idle_latency_figures(ref int lat[$], output int worst, output real mean,
                                             output int median);
  int sorted[$];
  worst  = 0;
  mean   = 0.0;
  median = 0;
  if (lat.size() == 0) return;
  sorted = lat;
  sorted.sort();
  foreach (sorted[i]) mean += real'(sorted[i]);
  mean   = mean / real'(sorted.size());
  worst  = sorted[sorted.size()-1];
  median = sorted[sorted.size()/2];
endfunction

function automatic void idle_report_latency(input string label);
  int  worst;
  int  median;
  real mean;
  idle_latency_figures(idle_latency_wire, worst, mean, median);
  $display(
      "RESULT %s first data flit on the wire: worst %0d, median %0d, mean %0.1f cycles over %0d exits (bound %0d)",
      label, worst, median, mean, idle_latency_wire.size(), IDLE_EXIT_BOUND);
  idle_latency_figures(idle_latency_delivery, worst, mean, median);
  $display(
      "RESULT %s first delivery to the partner: worst %0d, median %0d, mean %0.1f cycles over %0d exits (bound %0d)",
      label, worst, median, mean, idle_latency_delivery.size(), IDLE_EXIT_BOUND);
endfunction

// End of every idle test: counters of both dies against the ports, no
// protocol error, and the figures of the run
task automatic idle_finish();
  logic [31:0] data;
  if (!idle_watch) return;
  for (int d = 0; d < 2; d++) begin
    if (!env.st[d].link_up) continue;
    idle_read_counters(d);
    read_reg(d, IDLE_REG_PROTO_ERR, data);
    tb_check(data == 0, $sformatf("die %0d: PROTO_ERR reads %0d", d, data));
    $display(
        "RESULT idle die %0d: %0d entries, %0d exits, %0d refreshes, %0d false wakes, %0d %s, %0d cycles idle",
        d, idle_read[d][IDLE_CNT_ENTRIES], idle_read[d][IDLE_CNT_EXITS],
        idle_read[d][IDLE_CNT_REFRESHES], idle_read[d][IDLE_CNT_FALSE_WAKES],
        idle_read[d][IDLE_CNT_EXIT_FAILS], "failed exits", idle_read[d][IDLE_CNT_TX_CYCLES]);
  end
  if (idle_latency_wire.size() > 0) idle_report_latency("exit_latency");
endtask

// Residency of each direction from the port over a window, with its exits
// all taken by the refresh timer alone
task automatic idle_refresh_window(input string label, input int cycles);
  longint cycles_seen[2];
  longint refreshes  [2];
  longint exits      [2];
  longint entries    [2];
  for (int d = 0; d < 2; d++) begin
    cycles_seen[d] = idle_seen[d][IDLE_CNT_TX_CYCLES];
    refreshes[d]   = idle_seen[d][IDLE_CNT_REFRESHES];
    exits[d]       = idle_seen[d][IDLE_CNT_EXITS];
    entries[d]     = idle_seen[d][IDLE_CNT_ENTRIES];
  end
  wait_cycles(cycles);
  for (int d = 0; d < 2; d++) begin
    cycles_seen[d] = idle_seen[d][IDLE_CNT_TX_CYCLES] - cycles_seen[d];
    refreshes[d]   = idle_seen[d][IDLE_CNT_REFRESHES] - refreshes[d];
    exits[d]       = idle_seen[d][IDLE_CNT_EXITS] - exits[d];
    entries[d]     = idle_seen[d][IDLE_CNT_ENTRIES] - entries[d];
    $display(
        "RESULT %s dir %0d: idle %0.3f of %0d cycles, %0d entries, %0d exits, %0d by refresh alone",
        label, d, real'(cycles_seen[d]) / real'(cycles), cycles, entries[d], exits[d],
        refreshes[d]);
    tb_check(entries[d] >= 2, $sformatf(
             "dir %0d: %0d entries in %0d cycles after the error", d, entries[d], cycles));
    tb_check(exits[d] == refreshes[d], $sformatf(
             "dir %0d: %0d of %0d exits not by the refresh timer, %0d cycles after the error",
             d,
             exits[d] - refreshes[d],
             exits[d],
             cycles
             ));
  end
endtask

// ==========================================================================
// Tests
// ==========================================================================
// Sparse traffic of every protocol: nothing lost, duplicated or reordered,
// and idle between the bursts in both directions
task automatic test_idle_sparse();
  bit reached;
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) idle_check_reset_values(d);
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  fork
    idle_sparse_traffic(0, 30, 200, 4_000);
    idle_sparse_traffic(1, 30, 200, 4_000);
  join
  idle_drain();
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  for (int d = 0; d < 2; d++) begin
    tb_check(idle_periods[d] >= 5, $sformatf(
             "die %0d: %0d idle periods under sparse traffic", d, idle_periods[d]));
    idle_read_counters(d);
  end
endtask

// Both directions idle, and a message from each die in the same cycle
task automatic test_idle_both();
  bit     reached;
  longint cause;
  for (int round = 0; round < 6; round++) begin
    if (round == 0) wait_link_up();
    env.watch_stall = 1'b1;
    idle_wait_both(IDLE_ENTRY_LIMIT, reached);
    cause = g_cycle;
    for (int d = 0; d < 2; d++) idle_push_one(d, (round % 2 == 0) ? 0 : 3);
    for (int d = 0; d < 2; d++) begin
      idle_wait_tx(d, 1'b0, 0, IDLE_EXIT_BOUND, reached);
      tb_check(idle_tx_fall[d] - cause <= IDLE_EXIT_BOUND, $sformatf(
               "die %0d: exit %0d cycles after the cause", d, idle_tx_fall[d] - cause));
    end
    $display("RESULT idle_both round %0d: exits %0d and %0d cycles after the requests", round,
             idle_tx_fall[0] - cause, idle_tx_fall[1] - cause);
    idle_drain();
    for (int d = 0; d < 2; d++) idle_check_cause(d, PX_CHUNK, "after a request woke both dies");
  end
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// A request that arrives after the entry decision: the entry goes ahead and
// the exit follows the minimum hold. Then requests closer together than the
// entry time keep both directions out of idle.
task automatic test_idle_entry_cause();
  bit              seen;
  bit              reached;
  longint          held;
  longint unsigned entries [2];
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int round = 0; round < 6; round++) begin
    int d;
    d = round % 2;
    idle_wait_tx(d, 1'b0, 0, IDLE_ENTRY_LIMIT, reached);
    idle_wait_entry(d, IDLE_ENTRY_LIMIT, seen);
    idle_push_one(d, 0);
    idle_wait_tx(d, 1'b1, 0, 64, reached);
    idle_wait_tx(d, 1'b0, 0, 2 * PM_MIN_HOLD, reached);
    held = idle_tx_fall[d] - idle_tx_rise[d];
    $display("RESULT idle_entry_cause round %0d: die %0d held idle for %0d cycles", round, d, held);
    tb_check(held >= PM_MIN_HOLD && held <= PM_MIN_HOLD + IDLE_EXIT_PIPE + IDLE_PORT_SLACK,
             $sformatf(
             "die %0d: idle held for %0d cycles with a cause owed from the entry, minimum hold %0d",
             d,
             held,
             PM_MIN_HOLD
             ));
    idle_drain();
    idle_check_cause(d, PX_CHUNK, "after a request during the entry");
  end

  // Requests every entry time minus 40 cycles
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  idle_push_one(0, 0);
  idle_wait_tx(0, 1'b0, 0, IDLE_EXIT_BOUND, reached);
  for (int d = 0; d < 2; d++) entries[d] = idle_seen[d][IDLE_CNT_ENTRIES];
  for (int i = 0; i < 24; i++) begin
    wait_cycles(idle_entry_time[0] - 40);
    idle_push_one(i % 2, 0);
  end
  for (int d = 0; d < 2; d++) begin
    tb_check(idle_seen[d][IDLE_CNT_ENTRIES] == entries[d], $sformatf(
             "die %0d: %0d entries with requests closer together than the entry time",
             d,
             idle_seen[d][IDLE_CNT_ENTRIES] - entries[d]
             ));
  end
  idle_drain();
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// Both IDLE flits of an entry broken on the wire: the receiver enters idle
// when its lanes go invalid. In selective mode the CRC errors raise no NAK.
task automatic test_idle_flits_lost();
  bit            reached;
  logic   [31:0] crc_before;
  logic   [31:0] data;
  longint        late;
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int round = 0; round < 2; round++) begin
    int d;
    int r;
    d = round;
    r = 1 - d;
    idle_wait_both(IDLE_ENTRY_LIMIT, reached);
    read_reg(r, REG_CRC_ERR, crc_before);
    idle_push_one(d, 0);
    idle_wait_tx(d, 1'b0, 0, IDLE_EXIT_BOUND, reached);
    u_channel.aim_flit(d, IDLE_AIM_IDLE, -1);
    u_channel.aim_flit(d, IDLE_AIM_IDLE, -1);
    idle_wait_tx(d, 1'b1, 0, IDLE_ENTRY_LIMIT, reached);
    wait_cycles(IDLE_RX_FOLLOW);
    tb_check(u_channel.aim_hits[d] == 2, $sformatf(
             "die %0d: %0d IDLE flits broken, 2 aimed", d, u_channel.aim_hits[d]));
    tb_check(idle_rx_prev[r], $sformatf("die %0d: receiver awake with the partner's lanes idle", r
             ));
    late = idle_rx_rise[r] - idle_tx_rise[d];
    $display(
        "RESULT idle_flits_lost die %0d: receiver in idle %0d cycles after the partner's lanes", r,
        late);
    read_reg(r, REG_CRC_ERR, data);
    tb_check(data == 2, $sformatf("die %0d: CRC_ERR reads %0d for two broken IDLE flits", r, data));
  end
  idle_refresh_window("idle_flits_lost",
                      3 * (int'(IDLE_TIMERS_RESET[15:0]) + int'(IDLE_TIMERS_RESET[31:16])));
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// Go-back-N on both dies: a null flit or an IDLE flit broken on the wire
// opens an error episode with nothing to replay. The link must return to
// idle rather than wake for a NAK at every NAK timeout.
task automatic test_idle_gbn(input bit idle_flit);
  bit          reached;
  logic [31:0] data;
  wait_link_up();
  env.watch_stall = 1'b1;
  tb_check(!sel_mode_expected(), "the go-back-N tests need +SEL_OFF=AB");
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  read_reg(1, REG_CRC_ERR, data);
  idle_push_one(0, 0);
  idle_wait_tx(0, 1'b0, 0, IDLE_EXIT_BOUND, reached);
  u_channel.aim_flit(0, idle_flit ? IDLE_AIM_IDLE : IDLE_AIM_NULL, -1);
  while (u_channel.aim_hits[0] == 0) @(posedge clk);
  $display("RESULT idle_gbn: %s flit broken at cycle %0d", idle_flit ? "IDLE" : "null", g_cycle);
  wait_cycles(IDLE_SETTLE_CYCLES);
  read_reg(1, REG_CRC_ERR, data);
  tb_check(data == 1, $sformatf("die 1: CRC_ERR reads %0d for one broken flit", data));
  idle_refresh_window(idle_flit ? "idle_gbn_idle" : "idle_gbn_null",
                      3 * (int'(IDLE_TIMERS_RESET[15:0]) + int'(IDLE_TIMERS_RESET[31:16])));
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// One bit error in each word of the block the receiver frames on, and in
// the marker, each in its own exit: no retrain and nothing lost
task automatic test_idle_exit_errors();
  bit          reached;
  bit          seen;
  logic [31:0] data;
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) link_clear_counters(d);
  for (int round = 0; round <= int'(TBLOCK_WORDS); round++) begin
    int d;
    int word;
    d    = round % 2;
    word = (round == int'(TBLOCK_WORDS)) ? -1 : round;
    idle_wait_both(IDLE_ENTRY_LIMIT, reached);
    u_channel.corrupt_exit(d, idle_expected_blocks(d) - 2, word);
    idle_push_one(d, $urandom_range(3));
    idle_wait_exit_done(d, IDLE_EXIT_BOUND, seen);
    tb_check(u_channel.exit_hits[d] == longint'(round / 2 + 1), $sformatf(
             "die %0d: exit word %0d not hit", d, word));
    idle_drain();
  end
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d after exit errors", d, data));
    read_reg(d, REG_CRC_ERR, data);
    tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d after exit errors", d, data));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after exit errors", d, data));
    idle_read_counters(d);
  end
endtask

// A lane of direction A to B dies while both directions are idle. The next
// exit fails at die B, whose retrain repairs the lane.
task automatic test_idle_lane_death();
  bit                 reached;
  bit                 fell;
  int unsigned        falls;
  logic        [31:0] data;
  phy_mask_t          good    [2];
  good = '{default: '1};
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) link_clear_counters(d);
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  idle_departure_ok = 1'b1;
  idle_expect_fails[1] = 1;
  falls = env.st[1].link_falls;
  u_channel.set_lane_dead(0, cfg.dead_lane);
  good[0][cfg.dead_lane] = 1'b0;
  tb_note($sformatf("lane %0d of direction A to B dead while idle", cfg.dead_lane));
  wait_cycles(IDLE_RX_FOLLOW);
  idle_push_one(0, 0);
  link_wait_fall(1, falls, 4 * IDLE_EXIT_BOUND, fell);
  tb_check(fell, "die 1 stayed active after an exit on a dead lane");
  wait_link_up();
  read_reg(1, REG_LINK_STATUS, data);
  tb_check(int'(data[11:8]) == IDLE_RETRAIN_IDLE_EXIT, $sformatf(
           "die 1: RETRAIN_CAUSE reads %0d after a failed exit, expected %0d",
           data[11:8],
           IDLE_RETRAIN_IDLE_EXIT
           ));
  check_retrain_cause(0, idle_partner_cause(0), "after the partner's failed exit");
  idle_expect_fails[0] = int'(idle_left_asleep[0]);
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 1, $sformatf("die %0d: RETRAIN reads %0d after a failed exit", d, data));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after a failed exit", d, data));
  end
  check_lane_maps(good);
  idle_departure_ok = 1'b0;
  fork
    idle_sparse_traffic(0, 6, 200, 3_000);
    idle_sparse_traffic(1, 6, 200, 3_000);
  join
  idle_drain();
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// A lane dies under traffic: the CRC burst detector starts the retrain
// within the bound it has without idle, and nothing is lost
task automatic test_idle_death_traffic();
  bit                 fell;
  int unsigned        falls;
  longint             died;
  longint             detect;
  logic        [31:0] data;
  phy_mask_t          good   [2];
  good = '{default: '1};
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) link_clear_counters(d);
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(5_000);
      while (idle_tx_prev[0] || idle_tx_prev[1]) @(posedge clk);
      wait_data_flit(0, (u_channel.mon[0].next_new + 1) & 255);
      idle_departure_ok = 1'b1;
      falls = env.st[1].link_falls;
      u_channel.set_lane_dead(0, cfg.dead_lane);
      good[0][cfg.dead_lane] = 1'b0;
      died = g_cycle;
      link_wait_fall(1, falls, 20_000, fell);
      detect = g_cycle - died;
      tb_check(fell, "die 1 stayed active after a lane died under traffic");
      $display("RESULT idle_death_traffic: retrain %0d cycles after the lane died (bound %0d)",
               detect, LINK_BURST_BOUND);
      tb_check(detect < LINK_BURST_BOUND, $sformatf(
               "die 1 left the active state %0d cycles after the lane died, CRC burst bound %0d",
               detect,
               LINK_BURST_BOUND
               ));
      check_retrain_cause(1, CAUSE_CRC_BURST, "after a lane died under traffic");
      wait_link_up();
      idle_departure_ok = 1'b0;
      check_lane_maps(good);
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_LINK_DOWN, data);
        tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after a lane died", d, data));
      end
      wait_cycles(5_000);
      gen_stop = 1'b1;
    end
  join
  idle_drain();
  gen_stop = 1'b0;
endtask

// Software retrain, link-down or reset while both directions are idle: the
// lanes leave idle for the training patterns, and idle resumes after it
task automatic idle_after_departure();
  bit reached;
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  idle_departure_ok = 1'b0;
  fork
    idle_sparse_traffic(0, 6, 200, 3_000);
    idle_sparse_traffic(1, 6, 200, 3_000);
  join
  idle_drain();
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// The lanes of both dies leave idle while the link trains. The power
// outputs are registers, so they may follow the fall of o_link_up by a few
// cycles.
function automatic void idle_check_training(input string what);
  for (int d = 0; d < 2; d++) begin
    if (!env.st[d].link_up && env.st[d].rst_pre && env.st[d].run_edges > 3 &&
        g_cycle - env.st[d].last_change > IDLE_PORT_SLACK) begin
      tb_check(!idle_tx_prev[d] && !idle_rx_prev[d], $sformatf(
               "die %0d: lanes or samplers in idle while training after %s", d, what));
    end
  end
endfunction

task automatic idle_watch_training(input string what, input longint limit);
  longint start;
  start = g_cycle;
  while (!(env.st[0].link_up && env.st[1].link_up) && g_cycle - start < limit) begin
    @(negedge clk);
    if (g_cycle - start > IDLE_DEPARTURE_WINDOW) idle_check_training(what);
  end
endtask

task automatic test_idle_retrain();
  bit                 reached;
  bit                 fell;
  bit                 error;
  int unsigned        falls   [2];
  logic        [31:0] data;
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) link_clear_counters(d);
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  idle_departure_ok = 1'b1;
  for (int d = 0; d < 2; d++) falls[d] = env.st[d].link_falls;
  env.apb[0].write(REG_CTRL, sel_ctrl(0) | CTRL_SW_RETRAIN, error);
  tb_check(!error, "CTRL write refused");
  for (int d = 0; d < 2; d++) begin
    link_wait_fall(d, falls[d], 20_000, fell);
    tb_check(fell, $sformatf("die %0d stayed active after a software retrain while idle", d));
  end
  idle_watch_training("a software retrain", 200_000);
  wait_link_up();
  check_retrain_cause(0, CAUSE_SOFTWARE, "after a software retrain while idle");
  check_retrain_cause(1, idle_partner_cause(1), "after the partner's software retrain");
  idle_expect_fails[1] = int'(idle_left_asleep[1]);
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 1, $sformatf("die %0d: RETRAIN reads %0d", d, data));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after a retrain", d, data));
  end
  idle_after_departure();
endtask

// A link-down while idle: die A's register request is given up with every
// sideband frame lost, which takes its link down, and die B follows at die
// A's fresh hello
task automatic test_idle_link_down();
  bit            reached;
  bit            error;
  longint        start;
  logic   [31:0] data;
  logic   [31:0] status;
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) link_clear_counters(d);
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  idle_departure_ok = 1'b1;
  idle_expect_fails = '{-1, -1};
  idle_write(0, IDLE_REG_SB_CFG, IDLE_SB_CFG_SHORT);
  for (int d = 0; d < 2; d++) u_channel.set_sb_error(d, 0.0, 1.0);
  env.apb[0].read(REMOTE_WINDOW | REG_ID, data, error);
  tb_check(error, "remote read answered with every sideband frame lost");
  for (int d = 0; d < 2; d++) u_channel.set_sb_error(d, 0.0, 0.0);
  idle_write(0, IDLE_REG_SB_CFG, IDLE_SB_CFG_RESET);

  // Both dies lose the link
  for (int d = 0; d < 2; d++) begin
    start  = g_cycle;
    status = '1;
    while (status[4] && g_cycle - start < 60_000) read_reg(d, REG_LINK_STATUS, status);
    tb_check(!status[4], $sformatf("die %0d: LINK_UP still set after the link-down", d));
    link_down_seen(d);
  end
  idle_watch_training("a link-down", 200_000);
  wait_link_up();
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data >= 1, $sformatf("die %0d: LINK_DOWN reads %0d", d, data));
    idle_check_reset_values(d);
  end
  read_reg(0, REG_SB_GIVE_UP, data);
  tb_check(data >= 1, $sformatf("die 0: SB_GIVE_UP reads %0d", data));
  idle_after_departure();
endtask

task automatic test_idle_reset(input int die);
  bit          reached;
  logic [31:0] data;
  wait_link_up();
  env.watch_stall = 1'b1;
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  idle_departure_ok = 1'b1;
  idle_expect_fails[1-die] = -1;
  env.start_reset(die, 32);
  while (env.st[die].rst_pre) @(posedge clk);
  while (!env.st[die].rst_pre) @(posedge clk);
  idle_watch_training($sformatf("the reset of die %0d", die), 200_000);
  wait_link_up();
  read_reg(1 - die, REG_LINK_DOWN, data);
  tb_check(data >= 1, $sformatf(
           "die %0d: LINK_DOWN reads %0d after the partner's reset", 1 - die, data));
  for (int d = 0; d < 2; d++) idle_check_reset_values(d);
  idle_after_departure();
endtask

// Register access over the sideband while both directions are idle wakes
// neither, and a write of PM_CTRL.EXIT wakes the die it reaches
task automatic test_idle_remote();
  bit                     reached;
  bit                     error;
  int                     tx_state;
  int                     rx_state;
  int                     cause;
  bit                     support;
  int                     blocks;
  logic            [31:0] data;
  longint unsigned        exits    [2];
  longint unsigned        refreshes[2];
  longint                 start;
  bit                     asleep;
  wait_link_up();
  env.watch_stall = 1'b1;
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  for (int d = 0; d < 2; d++) begin
    exits[d]     = idle_seen[d][IDLE_CNT_EXITS];
    refreshes[d] = idle_seen[d][IDLE_CNT_REFRESHES];
  end
  for (int d = 0; d < 2; d++) begin
    asleep = idle_both_asleep();
    idle_status(d, tx_state, rx_state, cause, support, blocks);
    if (asleep && idle_both_asleep()) begin
      tb_check(tx_state == PM_TX_IDLE && rx_state == PM_RX_IDLE, $sformatf(
               "die %0d: PM_STATUS shows states %0d and %0d with both directions idle",
               d,
               tx_state,
               rx_state
               ));
    end
    for (int i = 0; i < 6; i++) begin
      case (i % 3)
        0: begin
          env.apb[d].read(REMOTE_WINDOW | REG_ID, data, error);
          tb_check(!error && data == ID_VALUE, $sformatf(
                   "die %0d: partner ID reads %h while idle", d, data));
        end
        1: begin
          env.apb[d].read(REMOTE_WINDOW | IDLE_REG_CTRL, data, error);
          tb_check(!error && data == IDLE_CTRL_RESET, $sformatf(
                   "die %0d: partner PM_CTRL reads %h while idle", d, data));
        end
        default: begin
          env.apb[d].write(REMOTE_WINDOW | REG_WRR_WEIGHT, 32'h0000_0111, error);
          tb_check(!error, $sformatf("die %0d: partner WRR_WEIGHT write refused while idle", d));
        end
      endcase
    end
  end
  for (int d = 0; d < 2; d++) begin
    tb_check(
        idle_seen[d][IDLE_CNT_EXITS] - exits[d] == idle_seen[d][IDLE_CNT_REFRESHES] - refreshes[d],
        $sformatf(
        "die %0d: %0d exits not by refresh during register access over the sideband",
        d,
        (idle_seen[d][IDLE_CNT_EXITS] - exits[d]) - (idle_seen[d][IDLE_CNT_REFRESHES] - refreshes[d])
        ));
  end

  // Software exits, local on die A and through the window on die B
  for (int d = 0; d < 2; d++) begin
    idle_wait_both(IDLE_ENTRY_LIMIT, reached);
    start = g_cycle;
    if (d == 0) idle_write(0, IDLE_REG_CTRL, IDLE_CTRL_RESET | IDLE_CTRL_EXIT);
    else idle_write(0, REMOTE_WINDOW | IDLE_REG_CTRL, IDLE_CTRL_RESET | IDLE_CTRL_EXIT);
    idle_wait_tx(d, 1'b0, 0, IDLE_EXIT_BOUND, reached);
    tb_check(idle_tx_fall[d] > start, $sformatf("die %0d: no exit after a write of PM_CTRL.EXIT", d
             ));
    $display("RESULT idle_remote die %0d: exit %0d cycles after the start of the %s write", d,
             idle_tx_fall[d] - start, d == 0 ? "local" : "remote");
    idle_check_cause(d, PX_SOFTWARE, "after a write of PM_CTRL.EXIT");
    read_reg(d, IDLE_REG_CTRL, data);
    tb_check(data == IDLE_CTRL_RESET, $sformatf(
             "die %0d: PM_CTRL reads %h after an exit request", d, data));
  end
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// An eye-copy move under way or due when the link goes idle. Lane 3 of
// direction A to B drifts up at four times the specified rate until its
// monitor sampler walks the copy 64 codes lower, which is the start of the
// move. Traffic then stops, so that the entry follows within the move, and
// the drift slows to the specified rate. The move must complete after a
// later exit, with the data code inside the eye all the while.
localparam int IDLE_MOVE_LANE = 3;
localparam int IDLE_MOVE_FAST = 2_048;
localparam int IDLE_MOVE_LIMIT = 120_000;

int idle_move_outside;
bit idle_move_watch;

task automatic idle_move_observer();
  forever begin
    @(negedge clk);
    if (!idle_move_watch || !env.st[1].link_up || idle_tx_prev[0] || idle_rx_prev[1]) continue;
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      if (!u_channel.in_eye(0, l) && u_channel.tx_on[0][l]) begin
        idle_move_outside++;
        if (idle_move_outside <= 10) begin
          tb_check(1'b0, $sformatf(
                   "lane %0d: data code %0d outside the eye centred at %0d with traffic",
                   l,
                   u_channel.data_code_of(
                       0, l
                   ),
                   u_channel.eye_centre(
                       0, l
                   )
                   ));
        end
      end
    end
  end
endtask

task automatic test_idle_move();
  int            moves      [NUM_PHY_LANES];
  int            fails      [NUM_PHY_LANES];
  int            mon_code;
  longint        start;
  longint        move_start;
  longint        entry;
  logic   [31:0] data;
  wait_configured();
  u_channel.set_eye(0, IDLE_MOVE_LANE, 30, 40);
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) begin
    link_clear_counters(d);
    move_read(d, moves, fails);
  end
  move_clear();
  move_watch = 1'b1;
  move_start = -1;
  entry      = -1;
  fork
    idle_move_observer();
  join_none
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(2_000);
      u_channel.set_drift(0, IDLE_MOVE_LANE, IDLE_MOVE_FAST, 1);
      start    = g_cycle;
      mon_code = int'(b_phy_mon_code[IDLE_MOVE_LANE]);
      while (move_start < 0 && g_cycle - start < IDLE_MOVE_LIMIT) begin
        @(negedge clk);
        if (int'(b_phy_mon_code[IDLE_MOVE_LANE]) <= mon_code - NUM_CODES / 4) move_start = g_cycle;
        mon_code = int'(b_phy_mon_code[IDLE_MOVE_LANE]);
      end
      tb_check(move_start >= 0, "lane 3 never started a move");
      u_channel.set_drift(0, IDLE_MOVE_LANE, LINK_DRIFT_PERIOD, 1);
      idle_move_watch = 1'b1;
      gen_stop = 1'b1;
    end
  join
  gen_stop = 1'b0;

  // Entry during the move, and the move completed later
  start = g_cycle;
  while (!idle_tx_prev[0] && g_cycle - start < IDLE_ENTRY_LIMIT) @(posedge clk);
  entry = idle_tx_rise[0];
  while (move_down[0][IDLE_MOVE_LANE] < 1 && env.st[1].link_up &&
         g_cycle - start < IDLE_MOVE_LIMIT) begin
    @(posedge clk);
  end
  u_channel.set_drift(0, IDLE_MOVE_LANE, 0, 0);
  $display("RESULT idle_move: move started at %0d, entry at %0d, moved at %0d, %0d aborted jumps",
           move_start, entry, move_last_jump[0][IDLE_MOVE_LANE], move_aborts[0][IDLE_MOVE_LANE]);
  tb_check(move_down[0][IDLE_MOVE_LANE] == 1, "lane 3 did not complete its move after idle");
  wait_cycles(4_000);
  move_watch      = 1'b0;
  idle_move_watch = 1'b0;
  move_read(1, moves, fails);
  tb_check(moves[IDLE_MOVE_LANE] == 1 && fails[IDLE_MOVE_LANE] == 0, $sformatf(
           "die 1 lane 3: LANE_MOVE reads %0d moves and %0d failed",
           moves[IDLE_MOVE_LANE],
           fails[IDLE_MOVE_LANE]
           ));
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d after the move", d, data));
    read_reg(d, REG_CRC_ERR, data);
    tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d after the move", d, data));
    idle_read_counters(d);
  end
endtask

// Half width in both directions, as in the half-width test
task automatic test_idle_half();
  int        dead    [2] [3];
  phy_mask_t good    [2];
  bit        reached;
  dead = '{'{2, 9, 15}, '{0, 3, 5}};
  good = '{default: '1};
  wait_configured();
  for (int dir = 0; dir < 2; dir++) begin
    for (int i = 0; i < 3; i++) begin
      u_channel.set_lane_dead(dir, dead[dir][i]);
      good[dir][dead[dir][i]] = 1'b0;
    end
  end
  wait_link_up();
  env.watch_stall = 1'b1;
  check_lane_maps(good);
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  fork
    idle_sparse_traffic(0, 16, 200, 4_000);
    idle_sparse_traffic(1, 16, 200, 4_000);
  join
  idle_drain();
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  for (int d = 0; d < 2; d++) begin
    tb_check(idle_periods[d] >= 3, $sformatf(
             "die %0d: %0d idle periods at half width", d, idle_periods[d]));
    idle_read_counters(d);
  end
endtask

// PM_CTRL.ENABLE cleared on one die before training: neither direction
// ever enters idle
task automatic idle_setup_off();
  string dies;
  int    d;
  if (!$value$plusargs("IDLE_OFF=%s", dies)) $fatal(1, "+IDLE_OFF=A or B is needed");
  d = (dies == "B") ? 1 : 0;
  wait_configured();
  while (!env.st[d].rst_pre) @(posedge clk);
  idle_write(d, IDLE_REG_CTRL, IDLE_CTRL_OFF);
endtask

task automatic test_idle_off();
  int tx_state;
  int rx_state;
  int cause;
  bit support;
  int blocks;
  wait_link_up();
  env.watch_stall = 1'b1;
  fork
    idle_sparse_traffic(0, 10, 2_000, 6_000);
    idle_sparse_traffic(1, 10, 2_000, 6_000);
  join
  idle_drain();
  wait_cycles(idle_refresh[0]);
  for (int d = 0; d < 2; d++) begin
    tb_check(idle_seen[d][IDLE_CNT_ENTRIES] == 0 && u_channel.mon_idle_flits[d] == 0, $sformatf(
             "die %0d: %0d idle periods and %0d IDLE flits with idle off on %s",
             d,
             idle_seen[d][IDLE_CNT_ENTRIES],
             u_channel.mon_idle_flits[d],
             idle_enable[0] ? "die B" : "die A"
             ));
    idle_status(d, tx_state, rx_state, cause, support, blocks);
    tb_check(support == idle_enable[1-d] && blocks == int'(IDLE_CTRL_RESET[7:4]), $sformatf(
             "die %0d: PM_STATUS shows partner support %0b and %0d blocks, %s %0b",
             d,
             support,
             blocks,
             "partner enable",
             idle_enable[1-d]
             ));
    idle_read_counters(d);
  end
endtask

// Saturated traffic never enters idle, and the slot use keeps its target.
// The run is that of the throughput test, so its figures compare directly.
task automatic test_idle_saturated();
  longint unsigned bytes     [2];
  longint unsigned used      [2];
  longint unsigned flits     [2];
  longint          entries   [2];
  longint unsigned idle_flits[2];
  real             slot_rate;
  real             user_rate;
  saturate();
  cfg.write_percent = 50;
  cfg.max_len = 63;
  wait_link_up();
  env.watch_stall = 1'b1;
  fork
    saturate_traffic();
    begin
      wait_cycles(5_000);
      for (int d = 0; d < 2; d++) begin
        entries[d]    = idle_seen[d][IDLE_CNT_ENTRIES];
        idle_flits[d] = u_channel.mon_idle_flits[d];
      end
      measure(cfg.measure_cycles, bytes, used, flits);
      for (int d = 0; d < 2; d++) begin
        slot_rate = real'(used[d]) / (15.0 * real'(cfg.measure_cycles) / 4.0);
        user_rate = real'(bytes[d]) / real'(cfg.measure_cycles);
        $display(
            "RESULT idle_saturated slot_use dir %0d %0.4f of slot capacity (%0d slots, %0d flits, target 0.97)",
            d, slot_rate, used[d], flits[d]);
        $display("RESULT idle_saturated user_data dir %0d %0.2f bytes per cycle, %0.1f Gb/s", d,
                 user_rate, user_rate * 8.0 * 0.4);
        tb_check(slot_rate >= 0.97, $sformatf("dir %0d: slot use %0.4f below 0.97", d, slot_rate));
        tb_check(idle_seen[d][IDLE_CNT_ENTRIES] == entries[d], $sformatf(
                 "die %0d: %0d entries to idle under saturated traffic",
                 d,
                 idle_seen[d][IDLE_CNT_ENTRIES] - entries[d]
                 ));
        tb_check(u_channel.mon_idle_flits[d] == idle_flits[d], $sformatf(
                 "die %0d: %0d IDLE flits under saturated traffic",
                 d,
                 u_channel.mon_idle_flits[d] - idle_flits[d]
                 ));
      end
      gen_stop = 1'b1;
    end
  join
  gen_stop = 1'b0;
endtask

// A stuck lane drives the wire for a moment while its direction is idle:
// the receiver wakes, sees idle on every lane again and goes back to idle
localparam int IDLE_GLITCH_CYCLES = 40;

task automatic test_idle_false_wake();
  bit          reached;
  logic [31:0] data;
  int          lane    [2];
  lane = '{4, 11};
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) begin
    int r;
    r = 1 - d;
    idle_wait_both(IDLE_ENTRY_LIMIT, reached);
    u_channel.set_lane_mode(d, lane[d], 2);
    wait_cycles(IDLE_GLITCH_CYCLES);
    u_channel.set_lane_mode(d, lane[d], 0);
    wait_cycles(4 * IDLE_RX_FOLLOW);
    tb_check(idle_seen[r][IDLE_CNT_FALSE_WAKES] == 1, $sformatf(
             "die %0d: %0d false wakes seen at the ports after a glitch",
             r,
             idle_seen[r][IDLE_CNT_FALSE_WAKES]
             ));
    tb_check(idle_rx_prev[r] || !idle_tx_prev[d], $sformatf(
             "die %0d: receiver awake after a glitch on an idle lane", r));
    idle_push_one(d, 0);
    idle_drain();
  end
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d after false wakes", d, data));
    idle_read_counters(d);
  end
endtask

// Exit causes in PM_STATUS. A message with both directions idle wakes its
// sender for the chunk and the receiver for the ack. A message held in the
// receive queue by a fabric without egress credit is delivered once both
// directions are idle, and the freed link credits wake the receiver. A quiet
// link leaves idle by refresh. In go-back-N mode a broken IDLE flit draws a
// NAK that wakes its sender for a replay with nothing to resend.
localparam int IDLE_CREDIT_CLASS = 2;

task automatic test_idle_exit_causes();
  bit          reached;
  int          receiver;
  int unsigned count;
  longint      start;
  longint      exits     [2];
  longint      refreshes;
  wait_link_up();
  env.watch_stall = 1'b1;

  // Chunk and ack
  for (int d = 0; d < 2; d++) begin
    idle_wait_both(IDLE_ENTRY_LIMIT, reached);
    idle_push_one(d, 0);
    idle_wait_tx(d, 1'b0, 0, IDLE_EXIT_BOUND, reached);
    idle_wait_tx(1 - d, 1'b0, 0, 2 * IDLE_EXIT_BOUND, reached);
    idle_drain();
    idle_check_cause(d, PX_CHUNK, "after a message with both directions idle");
    idle_check_cause(1 - d, PX_ACK_NAK, "after a message from the idle partner");
  end

  // Credit return
  receiver = 1;
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  env.msg[receiver].blocked[IDLE_CREDIT_CLASS] = 1'b1;
  count = env.msg[receiver].rx_granted[IDLE_CREDIT_CLASS] + 1;
  for (int unsigned i = 0; i < count; i++) env.msg[0].push(2'(IDLE_CREDIT_CLASS));
  wait_cycles(IDLE_SETTLE_CYCLES);
  tb_check(
      env.msg_model[0].pending() == 1, $sformatf(
      "die 1: %0d messages waiting for an egress credit, 1 expected", env.msg_model[0].pending()));
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  exits[0] = idle_seen[0][IDLE_CNT_EXITS];
  refreshes = idle_seen[0][IDLE_CNT_REFRESHES];
  env.msg[receiver].blocked[IDLE_CREDIT_CLASS] = 1'b0;
  idle_wait_tx(receiver, 1'b0, 0, IDLE_EXIT_BOUND, reached);
  idle_drain();
  tb_check(idle_seen[0][IDLE_CNT_EXITS] - exits[0] == idle_seen[0][IDLE_CNT_REFRESHES] - refreshes,
           "die 0 left idle for its partner's credit return");
  idle_check_cause(receiver, PX_CREDIT, "after a delivery freed link credits");

  // Refresh of both directions
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  for (int d = 0; d < 2; d++) exits[d] = idle_seen[d][IDLE_CNT_EXITS];
  start = g_cycle;
  while ((idle_seen[0][IDLE_CNT_EXITS] == exits[0] || idle_seen[1][IDLE_CNT_EXITS] == exits[1]) &&
         g_cycle - start < idle_refresh[0] + idle_refresh[1]) begin
    @(posedge clk);
  end
  for (int d = 0; d < 2; d++) begin
    tb_check(idle_seen[d][IDLE_CNT_EXITS] > exits[d], $sformatf(
             "die %0d: no exit within %0d cycles of a quiet link", d, g_cycle - start));
  end
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  for (int d = 0; d < 2; d++) idle_check_cause(d, PX_REFRESH, "with the link quiet");

  // Replay with nothing outstanding
  if (!sel_mode_expected()) begin
    idle_wait_both(IDLE_ENTRY_LIMIT, reached);
    idle_push_one(0, 0);
    idle_wait_tx(0, 1'b0, 0, IDLE_EXIT_BOUND, reached);
    u_channel.aim_flit(0, IDLE_AIM_IDLE, -1);
    while (u_channel.aim_hits[0] == 0) @(posedge clk);
    idle_wait_tx(0, 1'b1, 0, IDLE_ENTRY_LIMIT, reached);
    idle_wait_tx(0, 1'b0, 0, IDLE_ENTRY_LIMIT, reached);
    idle_drain();
    idle_check_cause(0, PX_REPLAY, "after a NAK for a broken IDLE flit");
  end
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// A lane of direction A to B slips by one bit while both directions are idle.
// Die B finds the comma of the exit blocks at a new offset on that lane, so
// the exit fails and the retrain aligns the lane again.
localparam int IDLE_SLIP_LANE = 6;

task automatic test_idle_slip();
  bit                 reached;
  bit                 fell;
  int unsigned        falls;
  logic        [31:0] data;
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) link_clear_counters(d);
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  idle_departure_ok = 1'b1;
  idle_expect_fails[1] = 1;
  falls = env.st[1].link_falls;
  u_channel.set_skew(0, IDLE_SLIP_LANE, u_channel.skew_ui[0][IDLE_SLIP_LANE] + 1);
  tb_note($sformatf("lane %0d of direction A to B slips by one bit while idle", IDLE_SLIP_LANE));
  wait_cycles(IDLE_RX_FOLLOW);
  idle_push_one(0, 0);
  link_wait_fall(1, falls, 4 * IDLE_EXIT_BOUND, fell);
  tb_check(fell, "die 1 stayed active after an exit on a slipped lane");
  wait_link_up();
  check_retrain_cause(1, CAUSE_IDLE_EXIT, "after an exit on a slipped lane");
  check_retrain_cause(0, idle_partner_cause(0), "after the partner's failed exit");
  idle_expect_fails[0] = int'(idle_left_asleep[0]);
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 1, $sformatf("die %0d: RETRAIN reads %0d after a failed exit", d, data));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after a failed exit", d, data));
  end
  idle_after_departure();
endtask

// --------------------------------------------------------------------------
// Measured targets
// --------------------------------------------------------------------------
// Exit latency: one item at a time with both directions idle, from each die
// and of each kind, then the same during the entry, where the minimum hold
// adds to the exit. The fabric holds nothing back.
task automatic test_idle_exit_latency();
  bit reached;
  bit seen;
  int rounds;
  rounds = 40;
  idle_fast_fabric();
  idle_latency_strict = 1'b1;
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int round = 0; round < rounds; round++) begin
    int d;
    d = round % 2;
    if (round < rounds * 4 / 5) begin
      idle_wait_both(IDLE_ENTRY_LIMIT, reached);
      wait_cycles($urandom_range(200));
    end else begin
      idle_wait_tx(d, 1'b0, 0, IDLE_ENTRY_LIMIT, reached);
      idle_wait_entry(d, IDLE_ENTRY_LIMIT, seen);
    end
    idle_push_one(d, (round / 2) % 4 == 2 ? 3 : (round / 2) % 4);
    idle_drain();
  end
  tb_check(idle_latency_wire.size() >= rounds && idle_latency_delivery.size() >= rounds, $sformatf(
           "%0d and %0d exits timed for %0d requests",
           idle_latency_wire.size(),
           idle_latency_delivery.size(),
           rounds
           ));
  idle_report_latency("exit_latency");
  idle_latency_wire.delete();
  idle_latency_delivery.delete();
endtask

// Residency with no traffic and drift on every lane, from PM_TX_IDLE_CYCLES
// and from the port over the same window
task automatic test_idle_residency();
  bit            reached;
  int            cycles;
  longint        start;
  longint        port     [2];
  logic   [31:0] data;
  logic   [31:0] count    [2];
  longint        exits    [2];
  longint        refreshes[2];
  real           rate;
  cycles = link_plusarg("IDLE_CYCLES", 100_000);
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, LINK_DRIFT_PERIOD);
  drift_meter_start();
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);
  for (int d = 0; d < 2; d++) begin
    link_clear_counters(d);
    read_reg(d, IDLE_COUNTER_ADDR[IDLE_CNT_TX_CYCLES], data);
    idle_read[d][IDLE_CNT_TX_CYCLES] += longint'(data);
    port[d]      = idle_seen[d][IDLE_CNT_TX_CYCLES];
    exits[d]     = idle_seen[d][IDLE_CNT_EXITS];
    refreshes[d] = idle_seen[d][IDLE_CNT_REFRESHES];
  end
  start = g_cycle;
  wait_cycles(cycles);
  for (int d = 0; d < 2; d++) begin
    read_reg(d, IDLE_COUNTER_ADDR[IDLE_CNT_TX_CYCLES], count[d]);
    idle_read[d][IDLE_CNT_TX_CYCLES] += longint'(count[d]);
    port[d]      = idle_seen[d][IDLE_CNT_TX_CYCLES] - port[d];
    exits[d]     = idle_seen[d][IDLE_CNT_EXITS] - exits[d];
    refreshes[d] = idle_seen[d][IDLE_CNT_REFRESHES] - refreshes[d];
  end
  for (int d = 0; d < 2; d++) begin
    rate = real'(count[d]) / real'(g_cycle - start);
    $display(
        "RESULT idle_residency dir %0d from PM_TX_IDLE_CYCLES %0.4f (%0d of %0d cycles, target %0.2f)",
        d, rate, count[d], g_cycle - start, IDLE_RESIDENCY_TARGET);
    tb_check(rate >= IDLE_RESIDENCY_TARGET, $sformatf(
             "dir %0d: residency %0.4f from PM_TX_IDLE_CYCLES", d, rate));
    rate = real'(port[d]) / real'(g_cycle - start);
    $display("RESULT idle_residency dir %0d at the port %0.4f (%0d of %0d cycles, target %0.2f)",
             d, rate, port[d], g_cycle - start, IDLE_RESIDENCY_TARGET);
    tb_check(rate >= IDLE_RESIDENCY_TARGET, $sformatf(
             "dir %0d: residency %0.4f at the port", d, rate));
    $display("RESULT idle_residency dir %0d: %0d exits, %0d of them by refresh alone", d, exits[d],
             refreshes[d]);
    tb_check(exits[d] > 0 && exits[d] == refreshes[d], $sformatf(
             "dir %0d: %0d exits with no traffic, %0d by refresh alone", d, exits[d], refreshes[d]
             ));
    idle_check_cause(d, PX_REFRESH, "with no traffic");
  end
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d with no traffic", d, data));
    read_reg(d, REG_CRC_ERR, data);
    tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d with no traffic", d, data));
    idle_read_counters(d);
  end
  drift_meter_check("idle_residency");
  for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, 0);
endtask

// Idle, refreshes and sparse traffic under drift at the specified rate on
// every lane, with the eyes placed as in the drift test so that lanes reach
// a range guard and move. Whenever a lane carries flits to an awake
// receiver its data code must be within two codes of the eye centre.
task automatic test_idle_drift();
  int                     cycles;
  int                     worst;
  int                     off_centre;
  longint                 start;
  longint unsigned        carried;
  bit                     passed     [            2] [NUM_PHY_LANES];
  logic            [31:0] data;
  int                     moves      [NUM_PHY_LANES];
  int                     fails      [NUM_PHY_LANES];
  cycles = link_plusarg("DRIFT_CYCLES", 200_000);
  wait_configured();
  link_place_eyes();
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      read_reg(d, LINK_REG_LANE_STATUS0 + 16'(8 * l), data);
      passed[d][l] = data[1];
      tb_check(data[1], $sformatf("die %0d: lane %0d failed eye training", d, l));
    end
    link_clear_counters(d);
    move_read(d, moves, fails);
  end
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      u_channel.set_drift(dir, l, LINK_DRIFT_PERIOD, link_drift_up[dir][l] ? 1 : -1);
    end
  end
  drift_meter_start();
  move_clear();
  move_watch = 1'b1;
  worst      = 0;
  off_centre = 0;
  carried    = 0;
  start      = g_cycle;
  fork
    begin
      idle_sparse_traffic(0, 1_000_000, 1_000, 12_000);
    end
    begin
      idle_sparse_traffic(1, 1_000_000, 1_000, 12_000);
    end
    begin
      while (g_cycle - start < cycles) begin
        @(negedge clk);
        for (int dir = 0; dir < 2; dir++) begin
          int rx;
          rx = link_rx_die(dir);
          if (!env.st[rx].link_up || idle_rx_prev[rx]) continue;
          for (int l = 0; l < NUM_PHY_LANES; l++) begin
            int residual;
            if (!passed[rx][l] || !u_channel.tx_on[dir][l]) continue;
            carried++;
            residual = u_channel.eye_residual(dir, l);
            if (residual < 0) residual = -residual;
            if (residual > worst) worst = residual;
            if (residual > LINK_CODE_TOLERANCE || !u_channel.in_eye(dir, l)) begin
              off_centre++;
              if (off_centre <= 10) begin
                tb_check(1'b0, $sformatf(
                         "%s lane %0d: data code %0d is %0d codes from the eye centre %0d",
                         u_channel.dir_name(
                             dir
                         ),
                         l,
                         u_channel.data_code_of(
                             dir, l
                         ),
                         u_channel.eye_residual(
                             dir, l
                         ),
                         u_channel.eye_centre(
                             dir, l
                         )
                         ));
              end
            end
          end
        end
      end
      gen_stop = 1'b1;
    end
  join
  drift_meter_check("idle_drift");
  for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, 0);
  move_watch = 1'b0;
  gen_stop   = 1'b0;
  idle_drain();

  $display(
      "RESULT idle_drift over %0d cycles: worst code error %0d (limit %0d) in %0d lane cycles with flits, %0d drift steps",
      g_cycle - start, worst, LINK_CODE_TOLERANCE, carried,
      u_channel.drift_moves[0] + u_channel.drift_moves[1]);
  tb_check(worst <= LINK_CODE_TOLERANCE && off_centre == 0, $sformatf(
           "data codes off the eye centre in %0d lane cycles, worst %0d codes", off_centre, worst));
  for (int dir = 0; dir < 2; dir++) begin
    $display(
        "RESULT idle_drift dir %0d: %0d idle periods, %0d exits by refresh, %0d moves down, %0d up",
        dir, idle_periods[dir], idle_seen[dir][IDLE_CNT_REFRESHES], move_total(dir, 1'b1),
        move_total(dir, 1'b0));
    tb_check(idle_periods[dir] >= 10 && idle_seen[dir][IDLE_CNT_REFRESHES] >= 1, $sformatf(
             "dir %0d: %0d idle periods and %0d refreshes in the run",
             dir,
             idle_periods[dir],
             idle_seen[dir][IDLE_CNT_REFRESHES]
             ));
  end
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_CRC_ERR, data);
    tb_check(data == 0, $sformatf("die %0d: CRC_ERR reads %0d under drift and idle", d, data));
    tb_check(u_channel.mon_crc_errors[d] == 0, $sformatf(
             "%s: flit monitor saw %0d flits with a bad CRC",
             u_channel.dir_name(
                 d
             ),
             u_channel.mon_crc_errors[d]
             ));
    read_reg(d, REG_RETRAIN, data);
    tb_check(data == 0, $sformatf("die %0d: RETRAIN reads %0d under drift and idle", d, data));
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d under drift and idle", d, data));
    idle_read_counters(d);
  end
endtask

// --------------------------------------------------------------------------
// Refresh interval
// --------------------------------------------------------------------------
localparam int IDLE_REFRESH_DEFAULT = int'(IDLE_TIMERS_RESET[15:0]);
localparam int IDLE_STAY_DEFAULT = int'(IDLE_TIMERS_RESET[31:16]);
localparam int IDLE_REFRESH_ROUNDS = 4;
localparam int IDLE_PERIOD_LIMIT = 30_000;

// Traffic in both directions for longer than the budget, one message from
// each die in every gap, which is well below the entry time
localparam int IDLE_REFRESH_TRAFFIC = 8_000;
localparam int IDLE_REFRESH_GAP = 64;

// Register test: the longest exit asked for by die B, so that the two
// directions load different budgets, the register values, and where in an
// idle period a rewrite of REFRESH lands
localparam logic [31:0] IDLE_CTRL_LONGEST_EXIT = 32'h0000_00F1;
localparam int IDLE_REFRESH_LOW = 2_000;
localparam int IDLE_REFRESH_OVER = 6_300;
localparam int IDLE_REFRESH_HIGH = 7_000;
localparam int IDLE_STAY_LEAST = 1_024;
localparam int IDLE_STAY_LONG = 3_000;
localparam int IDLE_STAY_PAST = 5_000;
localparam int IDLE_REWRITE_AT = 1_000;
localparam int IDLE_REWRITE_LOW = 2_500;
localparam int IDLE_REWRITE_MIDDLE = 4_000;

// Refresh interval of an entry decision in the first cycle of ACTIVE after a
// stay with nothing to send, where the budget has fallen for the stay
function automatic int idle_after_stay(input int d, input int stay, input int refresh);
  int cap;
  cap = idle_cap(longint'(idle_budget_load(idle_expected_blocks(d)) - stay));
  return (refresh < cap) ? refresh : cap;
endfunction

// Waits for idle period n of transmitter d to end and takes it from the log
task automatic idle_wait_period(input int d, input int n, output idle_period_t period,
                                output bit seen);
  longint start;
  start = g_cycle;
  while (idle_period_log[d].size() <= n && g_cycle - start < IDLE_PERIOD_LIMIT) @(posedge clk);
  seen = idle_period_log[d].size() > n;
  tb_check(seen, $sformatf(
           "die %0d: idle period %0d not over within %0d cycles", d, n, IDLE_PERIOD_LIMIT));
  if (seen) period = idle_period_log[d][n];
endtask

// The next idle period of d ends by the refresh timer after the interval
// given, measured as electrical idle at the port less the exit pipe
task automatic idle_expect_next(input int d, inout int n, input int interval, input string what);
  idle_period_t period;
  bit           seen;
  longint       length;
  idle_wait_period(d, n, period, seen);
  n++;
  if (!seen) return;
  length = period.held - IDLE_EXIT_PIPE;
  $display(
      "RESULT %s die %0d period %0d: electrical idle from cycle %0d for %0d cycles %s, %0d expected (%s, cap %0d to %0d)",
      cfg.test_name, d, n - 1, period.rise, length, "less the exit pipe", interval, what,
      period.cap_low, period.cap_high);
  tb_check(
      !period.other_cause && length >= interval - IDLE_PORT_SLACK &&
               length <= interval + IDLE_PORT_SLACK,
      $sformatf(
      "die %0d: %s: idle period %0d from cycle %0d held %0d cycles less the exit pipe, %s %0d%s",
      d,
      what,
      n - 1,
      period.rise,
      length,
      "refresh interval",
      interval,
      period.other_cause ? ", with another exit cause seen" : ""
      ));
endtask

task automatic idle_skip_next(input int d, inout int n);
  idle_period_t period;
  bit           seen;
  idle_wait_period(d, n, period, seen);
  n++;
endtask

task automatic idle_set_timers(input int d, input int stay, input int refresh);
  idle_write(d, IDLE_REG_TIMERS, {16'(stay), 16'(refresh)});
endtask

// Rewrites PM_TIMERS in the next idle period of d, IDLE_REWRITE_AT cycles
// after its lanes went idle
task automatic idle_rewrite_in_idle(input int d, input int stay, input int refresh);
  bit reached;
  idle_wait_tx(d, 1'b1, IDLE_REWRITE_AT, IDLE_ENTRY_LIMIT, reached);
  tb_check(
      idle_tx_prev[d] && g_cycle - idle_tx_rise[d] < 2 * IDLE_REWRITE_AT, $sformatf(
      "die %0d: REFRESH rewritten %0d cycles into the idle period", d, g_cycle - idle_tx_rise[d]));
  idle_set_timers(d, stay, refresh);
endtask

// Every exit of d so far was by the refresh timer alone, in the counters
// and at the ports
task automatic idle_check_all_refreshes(input int d, input int least);
  idle_check_cause(d, PX_REFRESH, "after refreshes alone");
  idle_read_counters(d);
  tb_check(
      idle_read[d][IDLE_CNT_EXITS] >= least &&
               idle_read[d][IDLE_CNT_REFRESHES] == idle_read[d][IDLE_CNT_EXITS] &&
               idle_seen[d][IDLE_CNT_REFRESHES] == idle_seen[d][IDLE_CNT_EXITS],
      $sformatf(
      "die %0d: PM_EXITS sums to %0d and PM_REFRESHES to %0d, %0d exits and %0d %s, %0d expected",
      d,
      idle_read[d][IDLE_CNT_EXITS],
      idle_read[d][IDLE_CNT_REFRESHES],
      idle_seen[d][IDLE_CNT_EXITS],
      idle_seen[d][IDLE_CNT_REFRESHES],
      "refreshes seen at the ports, all by refresh and at least",
      least
      ));
endtask

// No traffic from link-up: the first idle period of each direction finds no
// budget and gets the floor, and every later one follows the stay closely
// enough for the whole interval
task automatic idle_refresh_first_die(input int d);
  int n;
  n = 0;
  idle_expect_next(d, n, IDLE_REFRESH_FLOOR, "first idle period after link-up");
  for (int i = 1; i < IDLE_REFRESH_ROUNDS; i++) begin
    idle_expect_next(d, n, IDLE_REFRESH_DEFAULT, "idle period after a refresh");
  end
endtask

task automatic test_idle_refresh_first();
  wait_link_up();
  env.watch_stall = 1'b1;
  fork
    idle_refresh_first_die(0);
    idle_refresh_first_die(1);
  join
  for (int d = 0; d < 2; d++) idle_check_all_refreshes(d, IDLE_REFRESH_ROUNDS);
endtask

// Traffic that runs on past the budget: the next idle period gets the floor,
// and the one after its refresh is whole again
task automatic idle_refresh_after_traffic(input int d, input int first);
  int n;
  n = first;
  idle_expect_next(d, n, IDLE_REFRESH_FLOOR, "first idle period after the traffic");
  idle_expect_next(d, n, IDLE_REFRESH_DEFAULT, "idle period after a refresh");
endtask

task automatic test_idle_refresh_traffic();
  bit     reached;
  int     first   [2];
  longint entries [2];
  longint start;
  idle_fast_fabric();
  wait_link_up();
  env.watch_stall = 1'b1;
  fork
    idle_refresh_first_die(0);
    idle_refresh_first_die(1);
  join
  idle_wait_both(IDLE_ENTRY_LIMIT, reached);

  for (int d = 0; d < 2; d++) entries[d] = idle_seen[d][IDLE_CNT_ENTRIES];
  start = g_cycle;
  while (g_cycle - start < IDLE_REFRESH_TRAFFIC) begin
    for (int d = 0; d < 2; d++) idle_push_one(d, 0);
    wait_cycles(IDLE_REFRESH_GAP);
  end
  tb_note(
      $sformatf(
      "messages every %0d cycles from both dies for %0d cycles", IDLE_REFRESH_GAP, g_cycle - start
      ));
  for (int d = 0; d < 2; d++) begin
    tb_check(
        idle_seen[d][IDLE_CNT_ENTRIES] == entries[d], $sformatf(
        "die %0d: %0d entries during the traffic", d, idle_seen[d][IDLE_CNT_ENTRIES] - entries[d]));
    first[d] = idle_period_log[d].size();
  end
  fork
    idle_refresh_after_traffic(0, first[0]);
    idle_refresh_after_traffic(1, first[1]);
  join
  idle_drain();
  for (int d = 0; d < 2; d++) idle_read_counters(d);
endtask

// Before link-up: die B asks for the longest exit, and both dies take the
// low REFRESH
task automatic idle_setup_refresh();
  wait_configured();
  for (int d = 0; d < 2; d++) begin
    while (!env.st[d].rst_pre) @(posedge clk);
    if (d == 1) idle_write(d, IDLE_REG_CTRL, IDLE_CTRL_LONGEST_EXIT);
    idle_set_timers(d, IDLE_STAY_DEFAULT, IDLE_REFRESH_LOW);
  end
endtask

// The same stay and REFRESH for several idle periods of d
task automatic idle_expect_after_stay(input int d, inout int n, input int stay, input int refresh,
                                      input int count);
  for (int i = 0; i < count; i++) begin
    idle_expect_next(d, n, idle_after_stay(d, stay, refresh), $sformatf(
                     "REFRESH %0d after a stay of %0d", refresh, stay));
  end
endtask

// Each write but the rewrites lands early in a stay, just after an exit.
// Where the stay changes, the decision that ends that stay may use either
// stay time, so the period after it is left to the observer.
task automatic idle_refresh_regs_die(input int d);
  int n;
  n = 0;

  // A low REFRESH below the floor and below the cap
  idle_expect_next(d, n, IDLE_REFRESH_LOW, "REFRESH 2000 after link-up");
  idle_expect_after_stay(d, n, IDLE_STAY_DEFAULT, IDLE_REFRESH_LOW, 2);

  // REFRESH above the cap after stays of several lengths
  idle_set_timers(d, IDLE_STAY_DEFAULT, IDLE_REFRESH_OVER);
  idle_expect_after_stay(d, n, IDLE_STAY_DEFAULT, IDLE_REFRESH_OVER, 3);
  idle_set_timers(d, IDLE_STAY_LEAST, IDLE_REFRESH_HIGH);
  idle_skip_next(d, n);
  idle_expect_after_stay(d, n, IDLE_STAY_LEAST, IDLE_REFRESH_HIGH, 2);
  idle_set_timers(d, IDLE_STAY_LONG, IDLE_REFRESH_DEFAULT);
  idle_skip_next(d, n);
  idle_expect_after_stay(d, n, IDLE_STAY_LONG, IDLE_REFRESH_DEFAULT, 2);
  idle_set_timers(d, IDLE_STAY_PAST, IDLE_REFRESH_DEFAULT);
  idle_skip_next(d, n);
  idle_expect_after_stay(d, n, IDLE_STAY_PAST, IDLE_REFRESH_DEFAULT, 2);

  // Rewrites in IDLE take effect at once, within the cap of the decision
  idle_rewrite_in_idle(d, IDLE_STAY_PAST, IDLE_REWRITE_LOW);
  idle_expect_next(d, n, IDLE_REWRITE_LOW, "REFRESH 6144 rewritten to 2500 at the floor");
  idle_expect_after_stay(d, n, IDLE_STAY_PAST, IDLE_REWRITE_LOW, 1);
  idle_set_timers(d, IDLE_STAY_DEFAULT, IDLE_REFRESH_DEFAULT);
  idle_skip_next(d, n);
  idle_rewrite_in_idle(d, IDLE_STAY_DEFAULT, IDLE_REFRESH_HIGH);
  idle_expect_next(d, n, idle_after_stay(d, IDLE_STAY_DEFAULT, IDLE_REFRESH_HIGH),
                   "REFRESH 6144 rewritten to 7000 under the cap");
  idle_expect_after_stay(d, n, IDLE_STAY_DEFAULT, IDLE_REFRESH_HIGH, 1);
  idle_rewrite_in_idle(d, IDLE_STAY_DEFAULT, IDLE_REWRITE_MIDDLE);
  idle_expect_next(d, n, IDLE_REWRITE_MIDDLE, "REFRESH 7000 rewritten to 4000 under the cap");
  idle_expect_after_stay(d, n, IDLE_STAY_DEFAULT, IDLE_REWRITE_MIDDLE, 1);
  idle_set_timers(d, IDLE_STAY_DEFAULT, IDLE_REFRESH_DEFAULT);
endtask

task automatic test_idle_refresh_regs();
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) begin
    tb_check(idle_expected_blocks(d
             ) == (d == 0 ? int'(IDLE_CTRL_LONGEST_EXIT[7:4]) : int'(IDLE_CTRL_RESET[7:4])),
             $sformatf("die %0d: the partner asked for %0d exit blocks", d, idle_expected_blocks(d)
             ));
  end
  fork
    idle_refresh_regs_die(0);
    idle_refresh_regs_die(1);
  join
  for (int d = 0; d < 2; d++) idle_check_all_refreshes(d, 20);
endtask

// --------------------------------------------------------------------------
// Test selection
// --------------------------------------------------------------------------
task automatic idle_dispatch(input string name);
  idle_init();
  hold_init();
  idle_watch = 1'b1;
  fork
    idle_observer();
  join_none
  case (name)
    "idle_sparse":          test_idle_sparse();
    "idle_both":            test_idle_both();
    "idle_entry_cause":     test_idle_entry_cause();
    "idle_flits_lost":      test_idle_flits_lost();
    "idle_gbn_null":        test_idle_gbn(1'b0);
    "idle_gbn_idle":        test_idle_gbn(1'b1);
    "idle_exit_errors":     test_idle_exit_errors();
    "idle_lane_death":      test_idle_lane_death();
    "idle_death_traffic":   test_idle_death_traffic();
    "idle_retrain":         test_idle_retrain();
    "idle_link_down":       test_idle_link_down();
    "idle_reset_a":         test_idle_reset(0);
    "idle_reset_b":         test_idle_reset(1);
    "idle_remote":          test_idle_remote();
    "idle_move":            test_idle_move();
    "idle_half":            test_idle_half();
    "idle_off": begin
      idle_setup_off();
      test_idle_off();
    end
    "idle_saturated":       test_idle_saturated();
    "idle_false_wake":      test_idle_false_wake();
    "idle_exit_causes":     test_idle_exit_causes();
    "idle_slip":            test_idle_slip();
    "idle_exit_latency":    test_idle_exit_latency();
    "idle_residency":       test_idle_residency();
    "idle_drift":           test_idle_drift();
    "idle_refresh_first":   test_idle_refresh_first();
    "idle_refresh_traffic": test_idle_refresh_traffic();
    "idle_refresh_regs": begin
      idle_setup_refresh();
      test_idle_refresh_regs();
    end
    default:                hold_dispatch(name);
  endcase
endtask
