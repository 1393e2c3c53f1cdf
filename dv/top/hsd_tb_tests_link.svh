// ============================================================================
// hsd_tb_tests_link.svh : lane slip, drift, replay timeout and retrain tests
// ============================================================================

// --------------------------------------------------------------------------
// Registers and limits
// --------------------------------------------------------------------------
localparam logic [15:0] LINK_REG_CRC_BURST = 16'h000C;
localparam logic [15:0] LINK_REG_TIMERS = 16'h0010;
localparam logic [15:0] LINK_REG_IRQ_STATUS = 16'h0024;
localparam logic [15:0] LINK_REG_IRQ_ENABLE = 16'h0028;
localparam logic [15:0] LINK_REG_MARKER_MISS = 16'h0088;
localparam logic [15:0] LINK_REG_TRAIN_FAIL = 16'h00A0;
localparam logic [15:0] LINK_REG_LANE_STATUS0 = 16'h0100;
localparam logic [31:0] LINK_IRQ_LINK_DOWN = 32'h0000_0002;
localparam logic [31:0] LINK_CTRL_LIMIT = 32'h0000_00F0;
localparam logic [31:0] LINK_BURST_OFF = 32'h0000_4000;
localparam logic [31:0] LINK_REPLAY_TIMER_OFF = 32'h0100_0000;

// A lost lock needs four missed markers in a row, and a replay timeout burst
// four default timeouts of 512 cycles, so a retrain that starts sooner than
// this after a slip can only come from the CRC burst detector.
localparam int LINK_BURST_BOUND = 4 * 512;
localparam int LINK_LOST_LOCK_MISSES = 4;

// Markers are 1,024 data cycles apart at full width. The fourth miss in a row
// falls three to four marker periods after the slip.
localparam int LINK_MARKER_PERIOD = MARKER_INTERVAL * BEATS_PER_FLIT + 1;
localparam int LINK_LOCK_EARLIEST = 3 * MARKER_INTERVAL * BEATS_PER_FLIT;
localparam int LINK_LOCK_LATEST = 5 * LINK_MARKER_PERIOD;

localparam int LINK_DRIFT_PERIOD = 8_192;
localparam int LINK_CODE_TOLERANCE = 2;
localparam int LINK_POLL_CYCLES = 32;

// An event reaches its status bit at the end of the cycle after its pulse,
// and o_irq follows one cycle later.
localparam int LINK_IRQ_LATENCY = 3;

// --------------------------------------------------------------------------
// Link-down bookkeeping
// --------------------------------------------------------------------------
bit     link_watch;
longint link_down_cycle   [2] = '{-1, -1};
bit     link_down_now     [2];
longint link_first_slverr [2] = '{-1, -1};
longint link_first_accept [2] = '{-1, -1};
longint link_early_abort  [2] = '{-1, -1};
int     link_outstanding  [2];
int     link_down_messages[2];
int     link_down_beats   [2];
int     link_down_aborts  [2];

function automatic int link_rx_die(input int dir);
  return 1 - dir;
endfunction

function automatic int link_rx_dir(input int d);
  return 1 - d;
endfunction

// Die d saw a link-down: its outstanding requests end in SLVERR and never
// reach the partner, and what was in flight either way may be lost.
function automatic void link_down_seen(input int d);
  link_down_cycle[d] = g_cycle;
  link_down_now[d]   = 1'b1;
  tb_note($sformatf("die %0d link-down interrupt", d));
  env.st[d].down_window = 1'b1;

  link_outstanding[d]   = 0;
  for (int id = 0; id < 256; id++) begin
    for (int i = 0; i < env.master[d].out_wr[id].size(); i++) begin
      env.master[d].out_wr[id][i].slverr_expected = 1'b1;
      link_outstanding[d]++;
    end
    for (int i = 0; i < env.master[d].out_rd[id].size(); i++) begin
      env.master[d].out_rd[id][i].slverr_expected = 1'b1;
      link_outstanding[d]++;
    end
  end
  env.axi_model[d].flush(1'b0);

  for (int s = 0; s < 2; s++) begin
    env.msg_model[s].mark_optional(1'b0);
    env.st_model[s].mark_optional(1'b0);
  end
  relink_clear[0] = 1'b1;
  relink_clear[1] = 1'b1;
  clear_flit_state();
endfunction

// Messages taken by a die after its own link-down wait in its ingress for
// the next link-up, so they must all arrive.
function automatic void link_messages_strict();
  for (int s = 0; s < 2; s++) begin
    if (link_down_cycle[s] < 0) continue;
    for (int c = 0; c < 4; c++) begin
      for (int i = 0; i < env.msg_model[s].exp_q[c].size(); i++) begin
        if (env.msg_model[s].exp_q[c][i].sent_cycle > link_down_cycle[s]) begin
          env.msg_model[s].exp_q[c][i].optional = 1'b0;
        end
      end
    end
  end
endfunction

// Port watch while the link-down test runs
always @(posedge clk) begin
  if (env != null && link_watch) begin
    for (int d = 0; d < 2; d++) begin
      logic irq;
      logic b_slverr;
      logic r_slverr;
      logic msg_out;
      logic beat_out;
      logic beat_abort;
      logic taken;

      irq = (d == 0) ? die_a.irq : die_b.irq;
      b_slverr   = (d == 0) ? (sub_a.bvalid && sub_a.bready && sub_a.bresp == AXI_SLVERR) :
                              (sub_b.bvalid && sub_b.bready && sub_b.bresp == AXI_SLVERR);
      r_slverr   = (d == 0) ? (sub_a.rvalid && sub_a.rready && sub_a.rresp == AXI_SLVERR) :
                              (sub_b.rvalid && sub_b.rready && sub_b.rresp == AXI_SLVERR);
      msg_out = (d == 0) ? msg_a.rx_valid : msg_b.rx_valid;
      beat_out = (d == 0) ? (st_a.rx_tvalid && st_a.rx_tready) : (st_b.rx_tvalid && st_b.rx_tready);
      beat_abort = (d == 0) ? (st_a.rx_tlast && st_a.rx_tkeep == '0) :
                              (st_b.rx_tlast && st_b.rx_tkeep == '0);
      taken      = (d == 0) ? ((sub_a.awvalid && sub_a.awready) || (sub_a.wvalid && sub_a.wready) ||
                               (sub_a.arvalid && sub_a.arready)) :
                              ((sub_b.awvalid && sub_b.awready) || (sub_b.wvalid && sub_b.wready) ||
                               (sub_b.arvalid && sub_b.arready));

      if (irq === 1'b1 && link_down_cycle[d] < 0) link_down_seen(d);
      if ((b_slverr === 1'b1 || r_slverr === 1'b1) && link_first_slverr[d] < 0) begin
        link_first_slverr[d] = g_cycle;
      end
      if (taken === 1'b1 && !env.st[d].link_up && !env.st[d].near_change(
              LINK_TOLERANCE
          ) && link_first_accept[d] < 0) begin
        link_first_accept[d] = g_cycle;
      end

      // Egress in the down state
      if (link_down_now[d] && !env.st[d].link_up) begin
        if (msg_out === 1'b1) link_down_messages[d]++;
        if (beat_out === 1'b1) begin
          if (beat_abort) link_down_aborts[d]++;
          else link_down_beats[d]++;
        end
      end
      if (link_down_now[d] && env.st[d].link_up) link_down_now[d] = 1'b0;
    end
  end
end

// The abort beat of a cut frame can reach the port up to the interrupt
// latency before o_irq shows the link-down. Its frame is taken as cut one
// half cycle before the beat is sampled, and the link-down must follow in
// time (checked at the end of the test).
always @(negedge clk) begin
  if (env != null && link_watch) begin
    for (int d = 0; d < 2; d++) begin
      logic abort_next;
      abort_next = (d == 0) ? (st_a.rx_tvalid && st_a.rx_tready && st_a.rx_tlast && st_a.rx_tkeep == '0) :
                              (st_b.rx_tvalid && st_b.rx_tready && st_b.rx_tlast && st_b.rx_tkeep == '0);
      if (abort_next === 1'b1 && link_down_cycle[d] < 0 && link_early_abort[d] < 0 &&
          env.st_model[1-d].exp_q.size() > 0 && !env.st_model[1-d].exp_q[0].cut) begin
        env.st_model[1-d].exp_q[0].cut = 1'b1;
        link_early_abort[d] = g_cycle + 1;
        tb_note($sformatf("die %0d: abort beat ahead of the link-down interrupt", d));
      end
    end
  end
end

// --------------------------------------------------------------------------
// Helpers
// --------------------------------------------------------------------------
function automatic int link_plusarg(input string name, input int fallback);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

task automatic link_clear_counters(input int d);
  logic [31:0] data;
  read_reg(d, REG_CRC_ERR, data);
  read_reg(d, LINK_REG_MARKER_MISS, data);
  read_reg(d, REG_RETRAIN, data);
  read_reg(d, LINK_REG_TRAIN_FAIL, data);
  read_reg(d, REG_LINK_DOWN, data);
  read_reg(d, REG_AXI_DISCARD, data);
  read_reg(d, REG_MSG_DISCARD, data);
  read_reg(d, REG_ST_DISCARD, data);
endtask

task automatic link_write(input int d, input logic [15:0] addr, input logic [31:0] value);
  bit error;
  env.apb[d].write(addr, value, error);
  tb_check(!error, $sformatf("die %0d: APB write of %h to %h ended in PSLVERR", d, value, addr));
endtask

// Waits for o_link_up of die d to fall
task automatic link_wait_fall(input int d, input int unsigned falls, input longint limit,
                              output bit fell);
  longint start;
  start = g_cycle;
  while (env.st[d].link_falls == falls && g_cycle - start < limit) @(posedge clk);
  fell = (env.st[d].link_falls != falls);
endtask

// ============================================================================
// Bit or word slip of one lane under traffic
// ============================================================================
// With +SLIP_TRIGGER=lock the CRC burst detector and the replay timer are
// turned off, so the slip must be caught as a lost lock.
task automatic test_slip(input int slip_ui);
  bit                     lock;
  string                  trigger;
  int                     dir;
  int                     lane;
  int                     rx;
  int                     tx;
  int                     burst_count;
  int unsigned            falls;
  int unsigned            tx_falls;
  longint                 slipped;
  longint                 detect;
  bit                     fell;
  string                  label;
  logic            [31:0] data;
  logic            [31:0] crc_errors  [2];
  logic            [31:0] misses      [2];
  logic            [31:0] retrains    [2];
  longint unsigned        bytes       [2];
  phy_mask_t              good        [2];

  dir   = link_plusarg("SLIP_DIR", 0);
  lane  = link_plusarg("SLIP_LANE", 7);
  rx    = link_rx_die(dir);
  tx    = 1 - rx;
  label = (slip_ui == 1) ? "bit_slip" : "word_slip";
  good  = '{default: '1};
  lock  = $value$plusargs("SLIP_TRIGGER=%s", trigger) && trigger == "lock";
  if (lock) label = {label, "_lock"};

  wait_link_up();
  env.watch_stall = 1'b1;
  if (lock) begin
    for (int d = 0; d < 2; d++) begin
      link_write(d, LINK_REG_CRC_BURST, LINK_BURST_OFF);
      link_write(d, LINK_REG_TIMERS, LINK_REPLAY_TIMER_OFF);
    end
  end
  read_reg(rx, LINK_REG_CRC_BURST, data);
  burst_count = int'(data[3:0]);
  for (int d = 0; d < 2; d++) link_clear_counters(d);

  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(4_000);

      // Slip the lane later by one bit or one word
      falls = env.st[rx].link_falls;
      tx_falls = env.st[tx].link_falls;
      u_channel.set_skew(dir, lane, u_channel.skew_ui[dir][lane] + slip_ui);
      slipped = g_cycle;
      tb_note($sformatf(
              "%s: lane %0d of %s slips by %0d UI", label, lane, u_channel.dir_name(dir), slip_ui));

      // Retrain trigger
      link_wait_fall(rx, falls, 20_000, fell);
      tb_check(fell, $sformatf("die %0d stayed active after lane %0d slipped", rx, lane));
      detect = g_cycle - slipped;
      if (fell && lock) begin
        tb_check(detect >= LINK_LOCK_EARLIEST && detect <= LINK_LOCK_LATEST, $sformatf(
                 "die %0d left the active state %0d cycles after the slip, %s %0d to %0d",
                 rx,
                 detect,
                 "lost lock expected from",
                 LINK_LOCK_EARLIEST,
                 LINK_LOCK_LATEST
                 ));
      end
      if (fell && !lock) begin
        tb_check(detect < LINK_BURST_BOUND, $sformatf(
                 "die %0d left the active state %0d cycles after the slip, CRC burst bound %0d",
                 rx,
                 detect,
                 LINK_BURST_BOUND
                 ));
      end
      if (fell) begin
        read_reg(rx, REG_LINK_STATUS, data);
        tb_check(data[4] && data[3:0] != 4'(LT_ACTIVE), $sformatf(
                 "die %0d: LINK_STATUS reads %h after the slip, expected a retrain with LINK_UP",
                 rx,
                 data
                 ));
        check_retrain_cause(rx, lock ? CAUSE_LOST_LOCK : CAUSE_CRC_BURST, "after the slip");
        link_wait_fall(tx, tx_falls, 20_000, fell);
        tb_check(fell, $sformatf("die %0d stayed active after the partner's retrain", tx));
        check_retrain_cause(tx, CAUSE_PARTNER, "after the partner's slip");
      end

      // Return to the active state
      wait_link_up();
      $display("RESULT %s detect %0d cycles, active again after %0d cycles", label, detect,
               g_cycle - slipped);
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_CRC_ERR, crc_errors[d]);
        read_reg(d, LINK_REG_MARKER_MISS, misses[d]);
        read_reg(d, REG_RETRAIN, retrains[d]);
        read_reg(d, REG_LINK_DOWN, data);
        tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after a slip", d, data));
        tb_check(retrains[d] == 1, $sformatf(
                 "die %0d: RETRAIN reads %0d after one slip, expected 1", d, retrains[d]));
        $display("RESULT %s die %0d: %0d CRC errors, %0d marker misses, %0d retrains", label, d,
                 crc_errors[d], misses[d], retrains[d]);
      end
      if (lock) begin
        tb_check(crc_errors[rx] > 0, $sformatf("die %0d: no CRC error after the slip", rx));
        tb_check(misses[rx] >= LINK_LOST_LOCK_MISSES, $sformatf(
                 "die %0d: MARKER_MISS reads %0d, too few for a lost lock", rx, misses[rx]));
      end else begin
        tb_check(crc_errors[rx] >= burst_count, $sformatf(
                 "die %0d: CRC_ERR reads %0d, below the burst count %0d that starts the retrain",
                 rx,
                 crc_errors[rx],
                 burst_count
                 ));
        tb_check(misses[rx] < LINK_LOST_LOCK_MISSES, $sformatf(
                 "die %0d: MARKER_MISS reads %0d, enough for a lost lock", rx, misses[rx]));
      end
      tb_check(
          crc_errors[tx] == 0, $sformatf(
          "die %0d: CRC_ERR reads %0d although its receive lanes were clean", tx, crc_errors[tx]));
      check_lane_maps(good);

      // Traffic after the retrain
      for (int d = 0; d < 2; d++) bytes[d] = user_bytes(d);
      wait_cycles(6_000);
      for (int d = 0; d < 2; d++) begin
        tb_check(user_bytes(d) > bytes[d], $sformatf(
                 "dir %0d: nothing delivered in 6,000 cycles after the retrain", d));
        read_reg(d, REG_CRC_ERR, data);
        tb_check(data == 0, $sformatf("die %0d: %0d CRC errors after the retrain", d, data));
      end
      tb_check(u_channel.mon_replays[dir] > 0, $sformatf(
               "%s: no replay on the wire after the retrain", u_channel.dir_name(dir)));
      gen_stop = 1'b1;
    end
  join
endtask

// ============================================================================
// Eye drift on every lane under saturated traffic
// ============================================================================
// In each direction half of the lanes train near code 96 and drift up, and
// the other half train near code 32 and drift down, so that every lane
// reaches a range guard once in the run and moves to the eye copy 64 codes
// away: lanes drifting up move down, lanes drifting down move up. Eye widths
// and start points are spread so that the moves fall due at different times.
// A lane whose skew leaves the aligner no room for its move ends that move in
// a MOVE_FAIL retrain, and only such retrains are accepted.
localparam int LINK_DRIFT_WIDTH_MIN = 40;
localparam int LINK_DRIFT_WIDTH_MAX = 46;
localparam int LINK_DRIFT_UP_CENTRE = 26;
localparam int LINK_DRIFT_DOWN_CENTRE = 33;
localparam int LINK_DRIFT_SPREAD = 5;

// The drift loop gives up this many cycles after its active count falls
// behind, so that a run with a retrain still ends with its figures.
localparam int LINK_DRIFT_SLACK = 60_000;

bit link_drift_up[2][NUM_PHY_LANES];

function automatic void link_place_eyes();
  for (int dir = 0; dir < 2; dir++) begin
    int lanes[$];
    for (int l = 0; l < NUM_PHY_LANES; l++) lanes.push_back(l);
    lanes.shuffle();
    foreach (lanes[i]) begin
      int l;
      int width;
      l                     = lanes[i];
      width                 = $urandom_range(LINK_DRIFT_WIDTH_MAX, LINK_DRIFT_WIDTH_MIN);
      link_drift_up[dir][l] = (i < NUM_PHY_LANES / 2);
      u_channel.set_eye(
          dir, l,
          (link_drift_up[dir][l] ? LINK_DRIFT_UP_CENTRE : LINK_DRIFT_DOWN_CENTRE) + $urandom_range(
          LINK_DRIFT_SPREAD), width);
    end
  end
endfunction

// --------------------------------------------------------------------------
// Aligner room for the moves under drift
// --------------------------------------------------------------------------
// A lane's bit offset is its UI delay in the channel modulo 32, and the word
// that holds its first bit gives its arrival. The deskew of the last alignment
// fixes the arrival of the latest kept lane, and the deskew delay of a lane is
// its distance from that word, also after a committed move has wrapped its
// offset. A lane with no room for the move that its drift calls for (a lane
// drifting up moves down) ends that move with a MOVE_FAIL retrain.
localparam int LINK_WORD_UI = WORD_W;
localparam int LINK_DESKEW_SPAN = 8;
localparam int LINK_CAUSE_WAIT = 20_000;

bit          link_room_running;
int          link_room_next;
int          link_latest_word       [2];
bit          link_kept              [2] [NUM_PHY_LANES];
int          link_room_ui           [2] [NUM_PHY_LANES];
bit          link_room_down         [2] [NUM_PHY_LANES];
bit          link_room_up           [2] [NUM_PHY_LANES];
int unsigned link_retrains_seen;
int unsigned link_retrains_accepted;
int unsigned link_fails_accepted    [2];

function automatic int link_lane_offset(input int dir, input int l);
  return link_room_ui[dir][l] % LINK_WORD_UI;
endfunction

function automatic int link_lane_delay(input int dir, input int l);
  return link_latest_word[dir] - link_room_ui[dir][l] / LINK_WORD_UI;
endfunction

// Deskew of the enabled lanes: each is tried as the latest lane from lane 0
// up, and the first try that keeps the most lanes within the span wins
function automatic void link_deskew(input int dir, input bit enabled[NUM_PHY_LANES]);
  int best;
  int kept;
  best = -1;
  kept = 0;
  for (int t = 0; t < NUM_PHY_LANES; t++) begin
    int count;
    if (!enabled[t]) continue;
    count = 0;
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      int ahead;
      ahead = link_room_ui[dir][t] / LINK_WORD_UI - link_room_ui[dir][l] / LINK_WORD_UI;
      if (enabled[l] && ahead >= 0 && ahead <= LINK_DESKEW_SPAN) count++;
    end
    if (count > kept) begin
      kept = count;
      best = t;
    end
  end
  link_latest_word[dir] = (best < 0) ? 0 : link_room_ui[dir][best] / LINK_WORD_UI;
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    int delay;
    delay = link_lane_delay(dir, l);
    link_kept[dir][l] = best >= 0 && enabled[l] && delay >= 0 && delay <= LINK_DESKEW_SPAN;
  end
endfunction

function automatic void link_room_judge(input int dir, input int l);
  int offset;
  int delay;
  offset                 = link_lane_offset(dir, l);
  delay                  = link_lane_delay(dir, l);
  link_room_down[dir][l] = link_kept[dir][l] && (offset < LINK_WORD_UI - 1 || delay >= 1);
  link_room_up[dir][l]   = link_kept[dir][l] && (offset > 0 || delay < LINK_DESKEW_SPAN);
endfunction

// Channel state of every lane and the room that it leaves
function automatic void link_room_sample(input int dir);
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    link_room_ui[dir][l] = u_channel.lane_delay_ui(dir, l);
    link_room_judge(dir, l);
  end
endfunction

function automatic bit link_room_blocked(input int dir, input int l);
  if (!link_kept[dir][l]) return 1'b0;
  return link_drift_up[dir][l] ? !link_room_down[dir][l] : !link_room_up[dir][l];
endfunction

function automatic string link_room_blocked_text(input int dir);
  string text;
  text = "";
  for (int l = 0; l < NUM_PHY_LANES; l++) begin
    if (!link_room_blocked(dir, l)) continue;
    text = {
      text,
      $sformatf(
          " %0d (move %s, offset %0d, delay %0d)",
          l,
          link_drift_up[dir][l] ? "down" : "up",
          link_lane_offset(
              dir, l
          ),
          link_lane_delay(
              dir, l
          )
      )
    };
  end
  return (text == "") ? " none" : text;
endfunction

// Deskew from the channel as it stood at the link-up, for the lanes that
// passed eye training, against the lanes that each die reports deskewed
task automatic link_room_align();
  bit     enabled  [NUM_PHY_LANES];
  bit     deskewed [            2] [NUM_PHY_LANES];
  longint up_cycle;
  up_cycle = g_cycle;
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) link_kept[dir][l] = 1'b0;
    link_room_sample(dir);
  end
  lane_status_read();
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      enabled[l]       = lane_passed(link_rx_die(dir), l);
      deskewed[dir][l] = lane_deskewed(link_rx_die(dir), l);
    end
    link_deskew(dir, enabled);
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      link_room_judge(dir, l);
      tb_check(deskewed[dir][l] == link_kept[dir][l], $sformatf(
               "%s lane %0d: DESKEWED reads %0b, the deskew of the lanes as delayed by the channel gives %0b",
               u_channel.dir_name(
                   dir
               ),
               l,
               deskewed[dir][l],
               link_kept[dir][l]
               ));
    end
    $display(
        "RESULT room %s at cycle %0d after a link-up: latest word %0d, lanes without room for their move:%s",
        u_channel.dir_name(dir), up_cycle, link_latest_word[dir], link_room_blocked_text(dir));
  end
endtask

// A retrain is accepted when one die records MOVE_FAIL, counted in LANE_MOVE
// of exactly one lane that had no room for the move of its drift, and the
// other die records the partner's request or the same kind of failure
task automatic link_room_retrain();
  longint                start;
  logic           [31:0] data;
  retrain_cause_t        cause    [            2];
  bit                    accepted;
  bit                    own;
  string                 text;
  int                    moves    [NUM_PHY_LANES];
  int                    fails    [NUM_PHY_LANES];
  int                    counted  [            2];
  start = g_cycle;
  while ((env.st[0].link_up || env.st[1].link_up) && g_cycle - start < LINK_CAUSE_WAIT) begin
    @(posedge clk);
  end
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_LINK_STATUS, data);
    cause[d] = retrain_cause(data);
  end
  link_retrains_seen++;
  accepted = 1'b1;
  own      = 1'b0;
  text     = "";
  counted  = '{0, 0};
  for (int d = 0; d < 2; d++) begin
    int dir;
    int failed;
    int lane;
    dir = link_rx_dir(d);
    if (cause[d] == CAUSE_PARTNER) continue;
    if (cause[d] != CAUSE_MOVE_FAIL) begin
      accepted = 1'b0;
      continue;
    end
    own    = 1'b1;
    failed = 0;
    lane   = -1;
    move_take(d, moves, fails);
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      if (fails[l] != 0) begin
        failed += fails[l];
        lane = l;
      end
    end
    counted[dir] = failed;
    text = {text, $sformatf(", %s counts %0d failed moves", u_channel.dir_name(dir), failed)};
    if (failed != 1) begin
      accepted = 1'b0;
      continue;
    end
    text = {
      text,
      $sformatf(
          " on lane %0d (drifting %s, offset %0d, delay %0d)",
          lane,
          link_drift_up[dir][lane] ? "up" : "down",
          link_lane_offset(
              dir, lane
          ),
          link_lane_delay(
              dir, lane
          )
      )
    };
    if (!link_room_blocked(dir, lane)) accepted = 1'b0;
  end
  accepted = accepted && own;
  if (accepted) begin
    link_retrains_accepted++;
    for (int dir = 0; dir < 2; dir++) link_fails_accepted[dir] += counted[dir];
  end
  $display("RESULT room retrain at cycle %0d: RETRAIN_CAUSE %s on die 0, %s on die 1%s, %s", start,
           cause[0].name(), cause[1].name(), text, accepted ? "accepted" : "not accepted");
  tb_check(accepted, $sformatf(
           "retrain at cycle %0d with RETRAIN_CAUSE %s on die 0 and %s on die 1%s is no MOVE_FAIL of a lane without room",
           start,
           cause[0].name(),
           cause[1].name(),
           text
           ));
endtask

// A copy jump must find room in the aligner for its direction
function automatic void link_room_judge_jump(input move_jump_t jump);
  int dir;
  dir = link_rx_dir(jump.die);
  tb_check(
      jump.code < jump.prev_code ? link_room_down[dir][jump.lane] : link_room_up[dir][jump.lane],
      $sformatf(
      "%s lane %0d: data code jumps from %0d to %0d with no room in the aligner (offset %0d, delay %0d)",
      u_channel.dir_name(
          dir
      ),
      jump.lane,
      jump.prev_code,
      jump.code,
      link_lane_offset(
          dir, jump.lane
      ),
      link_lane_delay(
          dir, jump.lane
      )
      ));
endfunction

// Every move must have room in the aligner when its data code jumps, and
// every retrain is classified once it has reached both dies. The jumps come
// from the data code watch, which must run, and the return of an aborted
// move needs no room. A jump is judged against the room of the cycle before
// it, so each pass waits for the watch's pass of the same cycle. Jumps seen
// before the link-up of both dies are passed over.
task automatic link_room_watch();
  bit up;
  bit was_up;
  link_retrains_seen     = 0;
  link_retrains_accepted = 0;
  link_fails_accepted    = '{0, 0};
  was_up                 = 1'b0;
  if (!move_watch) begin
    tb_check(1'b0, "the aligner room is watched without the data code watch");
    return;
  end
  while (link_room_running) begin
    @(negedge clk);
    wait (move_watched == g_cycle);
    up = env.st[0].link_up && env.st[1].link_up;
    if (up && !was_up) begin
      link_room_next = move_jumps.size();
      link_room_align();
    end else if (up) begin
      while (link_room_next < move_jumps.size()) begin
        if (!move_jumps[link_room_next].aborted) link_room_judge_jump(move_jumps[link_room_next]);
        link_room_next++;
      end
      for (int dir = 0; dir < 2; dir++) link_room_sample(dir);
    end else if (was_up) begin
      link_room_retrain();
    end
    was_up = up;
  end
endtask

task automatic test_drift();
  int                     cycles;
  int                     active;
  int                     elapsed;
  int                     worst;
  int                     off_centre;
  bit                     was_up;
  int                     inactive    [            2];
  int                     failed      [            2];
  bit                     passed      [            2] [NUM_PHY_LANES];
  int                     moves       [NUM_PHY_LANES];
  int                     fails       [NUM_PHY_LANES];
  logic            [31:0] data;
  logic            [31:0] crc_errors;
  logic            [31:0] retrains;
  int unsigned            falls       [            2];
  int unsigned            start_aw    [            2];
  int unsigned            start_msgs  [            2];
  int unsigned            start_frames[            2];
  longint unsigned        steps;

  cycles = link_plusarg("DRIFT_CYCLES", 400_000);
  saturate();
  cfg.max_len = 63;
  wait_configured();
  link_place_eyes();
  wait_link_up();
  env.watch_stall = 1'b1;

  // Lanes that passed eye training, each on the copy that drifts to its guard
  for (int d = 0; d < 2; d++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      read_reg(d, LINK_REG_LANE_STATUS0 + 16'(8 * l), data);
      passed[d][l] = data[1];
      tb_check(data[1], $sformatf("die %0d: lane %0d failed eye training", d, l));
    end
    link_clear_counters(d);
    move_read(d, moves, fails);
    falls[d] = env.st[d].link_falls;
    start_aw[d] = env.axi_model[d].delivered_aw + env.axi_model[d].delivered_ar;
    start_msgs[d] = env.msg_model[d].delivered[0] + env.msg_model[d].delivered[1] +
                    env.msg_model[d].delivered[2] + env.msg_model[d].delivered[3];
    start_frames[d] = env.st_model[d].frames_done;
  end
  for (int dir = 0; dir < 2; dir++) begin
    for (int l = 0; l < NUM_PHY_LANES; l++) begin
      int centre;
      centre = u_channel.eye_centre(dir, l);
      tb_check((centre > NUM_CODES / 2) == link_drift_up[dir][l], $sformatf(
               "%s lane %0d trained on the copy at code %0d", u_channel.dir_name(dir), l, centre));
      u_channel.set_drift(dir, l, LINK_DRIFT_PERIOD, link_drift_up[dir][l] ? 1 : -1);
    end
  end
  drift_meter_start();
  move_clear();
  move_watch        = 1'b1;
  link_room_running = 1'b1;

  worst             = 0;
  off_centre        = 0;
  active            = 0;
  elapsed           = 0;
  was_up            = 1'b1;
  inactive          = '{0, 0};
  fork
    saturate_traffic();
    link_room_watch();
    begin
      // Data code against the eye centre of the channel, every cycle, until
      // the link has carried traffic in both directions for the full time
      while (active < cycles && elapsed < cycles + LINK_DRIFT_SLACK) begin
        @(negedge clk);
        elapsed++;
        if (env.st[0].link_up && env.st[1].link_up) active++;
        for (int dir = 0; dir < 2; dir++) begin
          int rx;
          rx = link_rx_die(dir);
          if (!env.st[rx].link_up) begin
            inactive[dir]++;
            continue;
          end
          for (int l = 0; l < NUM_PHY_LANES; l++) begin
            int residual;
            if (!passed[rx][l]) continue;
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
      for (int dir = 0; dir < 2; dir++) u_channel.set_drift_all(dir, 0);
      link_room_running = 1'b0;
      gen_stop          = 1'b1;
    end
  join
  move_watch = 1'b0;
  drift_meter_check("drift");

  // Figures and counters
  steps = u_channel.drift_moves[0] + u_channel.drift_moves[1];
  $display(
      "RESULT drift over %0d cycles, %0d of them active: worst code error %0d (limit %0d), %0d drift steps",
      elapsed, active, worst, LINK_CODE_TOLERANCE, steps);
  tb_check(active >= cycles, $sformatf("link active for %0d of %0d cycles", active, elapsed));
  tb_check(worst <= LINK_CODE_TOLERANCE && off_centre == 0, $sformatf(
           "data codes off the eye centre in %0d lane cycles, worst %0d codes", off_centre, worst));
  tb_check(steps >= longint'(2 * NUM_PHY_LANES * (elapsed / LINK_DRIFT_PERIOD - 1)), $sformatf(
           "only %0d drift steps in %0d cycles", steps, elapsed));

  move_compare("after the drift", failed);
  for (int dir = 0; dir < 2; dir++) begin
    int down;
    int up;
    down = move_total(dir, 1'b1);
    up   = move_total(dir, 1'b0);
    $display("RESULT drift moves %s: %0d to the lower copy, %0d to the higher copy, %0d failed",
             u_channel.dir_name(dir), down, up, failed[dir]);
    tb_check(down > 0 && up > 0, $sformatf(
             "%s: %0d moves to the lower copy and %0d to the higher one, both are needed",
             u_channel.dir_name(
                 dir
             ),
             down,
             up
             ));
    tb_check(failed[dir] == link_fails_accepted[dir], $sformatf(
             "%s: %0d eye-copy moves failed, %0d of them in accepted MOVE_FAIL retrains",
             u_channel.dir_name(
                 dir
             ),
             failed[dir],
             link_fails_accepted[dir]
             ));
  end
  $display("RESULT drift: %0d retrains, %0d of them MOVE_FAIL of a lane without room",
           link_retrains_seen, link_retrains_accepted);

  for (int d = 0; d < 2; d++) begin
    int unsigned messages;
    read_reg(d, REG_CRC_ERR, crc_errors);
    read_reg(d, REG_RETRAIN, retrains);
    read_reg(d, REG_LINK_DOWN, data);
    $display("RESULT drift die %0d: %0d CRC errors, %0d retrains, %0d cycles not active", d,
             crc_errors, retrains, inactive[1-d]);
    $display("RESULT drift flit monitor %s: %0d flits, %0d bad CRC", u_channel.dir_name(d),
             u_channel.mon_flits[d], u_channel.mon_crc_errors[d]);
    tb_check(crc_errors == 0, $sformatf("die %0d: CRC_ERR reads %0d under drift", d, crc_errors));
    tb_check(u_channel.mon_crc_errors[d] == 0, $sformatf(
             "%s: flit monitor saw %0d flits with a bad CRC",
             u_channel.dir_name(
                 d
             ),
             u_channel.mon_crc_errors[d]
             ));
    tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d under drift", d, data));
    tb_check(
        retrains == link_retrains_accepted &&
                 env.st[d].link_falls == falls[d] + link_retrains_accepted,
        $sformatf(
        "die %0d: RETRAIN reads %0d and o_link_up fell %0d times under drift, %0d MOVE_FAIL retrains of lanes without room",
        d,
        retrains,
        env.st[d].link_falls - falls[d],
        link_retrains_accepted
        ));

    // Every protocol carried traffic in both directions
    messages = env.msg_model[d].delivered[0] + env.msg_model[d].delivered[1] +
               env.msg_model[d].delivered[2] + env.msg_model[d].delivered[3];
    tb_check(
        env.axi_model[d].delivered_aw + env.axi_model[d].delivered_ar > start_aw[d] &&
             messages > start_msgs[d] && env.st_model[d].frames_done > start_frames[d],
        $sformatf("dir %0d: a protocol carried nothing during the drift", d));
  end
endtask

// ============================================================================
// Retrain that cannot succeed, link-down and recovery
// ============================================================================
// Four dead lanes leave 7 good lanes in each half, so no lane map can be built.

// Counts the returns of die d to the reset state with the link state held,
// until its link-down is seen
task automatic link_count_failures(input int d, input longint limit, output int returns);
  longint        start;
  longint        cleared;
  bit            in_reset;
  logic   [31:0] data;
  start    = g_cycle;
  cleared  = -1;
  in_reset = 1'b0;
  returns  = 0;
  while (link_down_cycle[d] < 0 && g_cycle - start < limit) begin
    read_reg(d, REG_LINK_STATUS, data);
    if (data[4] && data[3:0] == 4'(LT_RESET)) begin
      if (!in_reset) returns++;
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
    end
    if (!data[4] && cleared < 0) cleared = g_cycle;
    if (cleared >= 0 && g_cycle - cleared > 16) break;
    wait_cycles(LINK_POLL_CYCLES);
  end
  if (cleared >= 0 || link_down_cycle[d] >= 0) begin
    tb_check(link_down_cycle[d] >= 0, $sformatf(
             "die %0d: LINK_UP cleared but o_irq did not show the link-down", d));
    if (link_down_cycle[d] < 0) link_down_seen(d);
  end
endtask

task automatic test_retrain_fail();
  int                     limit;
  int                     dead     [4];
  int                     returns  [2];
  int unsigned            falls    [2];
  longint                 died;
  longint                 restored;
  bit                     fell;
  logic            [31:0] data;
  longint unsigned        bytes    [2];
  phy_mask_t              good     [2];

  limit = link_plusarg("RETRAIN_LIMIT", 2);
  dead = '{0, 1, 9, 10};
  good = '{default: '1};
  cfg.error_percent = 0;

  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) begin
    link_write(d, REG_CTRL, (CTRL_RESET & ~LINK_CTRL_LIMIT) | 32'(limit << 4));
    read_reg(d, REG_CTRL, data);
    tb_check(data[7:4] == 4'(limit), $sformatf("die %0d: CTRL reads %h", d, data));
    link_write(d, LINK_REG_IRQ_ENABLE, LINK_IRQ_LINK_DOWN);
    link_clear_counters(d);
  end
  loss_start();

  fork
    traffic(100_000_000, 100_000_000, 100_000_000);
    begin
      wait_cycles(4_000);
      if ($test$plusargs("SLOW_FABRIC")) loss_slow_fabric(1'b1);

      // Lanes die in both directions
      for (int d = 0; d < 2; d++) falls[d] = env.st[d].link_falls;
      foreach (dead[i]) begin
        u_channel.set_lane_dead(0, dead[i]);
        u_channel.set_lane_dead(1, dead[i]);
      end
      died = g_cycle;
      tb_note("retrain_fail: lanes 0, 1, 9 and 10 dead in both directions");
      for (int d = 0; d < 2; d++) begin
        link_wait_fall(d, falls[d], 20_000, fell);
        tb_check(fell, $sformatf("die %0d stayed active after four lanes died", d));
      end

      // The link-down is seen through o_irq a few cycles late, so the agents
      // take SLVERR and new requests from here on, and the port watch checks
      // that neither came before the link-down.
      for (int d = 0; d < 2; d++) begin
        env.master[d].cut_outstanding();
        env.st[d].down_window = 1'b1;
      end
      link_watch = 1'b1;
      fork
        link_count_failures(0, 65_536 * (limit + 2), returns[0]);
        link_count_failures(1, 65_536 * (limit + 2), returns[1]);
      join

      // The receive queues were emptied at the link-down, so the fabric may
      // take the beat left on the port and the abort beat behind it
      if ($test$plusargs("SLOW_FABRIC")) loss_slow_fabric(1'b0);

      // Link-down after the programmed number of failures
      for (int d = 0; d < 2; d++) begin
        read_reg(d, LINK_REG_TRAIN_FAIL, data);
        tb_check(data == limit, $sformatf(
                 "die %0d: TRAIN_FAIL reads %0d at the link-down, RETRAIN_LIMIT %0d", d, data, limit
                 ));
        $display(
            "RESULT retrain_fail die %0d: link-down %0d cycles after the lanes died, %0d %s, TRAIN_FAIL %0d",
            d, link_down_cycle[d] - died, returns[d] + 1, "failed retrains", data);
        tb_check(link_down_cycle[d] >= 0, $sformatf("die %0d: no link-down", d));
        tb_check(returns[d] + 1 == limit, $sformatf(
                 "die %0d: link went down after %0d failed retrains, RETRAIN_LIMIT %0d",
                 d,
                 returns[d] + 1,
                 limit
                 ));
        read_reg(d, REG_LINK_DOWN, data);
        tb_check(data == 1, $sformatf("die %0d: LINK_DOWN reads %0d", d, data));
        read_reg(d, REG_RETRAIN, data);
        tb_check(data == 1, $sformatf("die %0d: RETRAIN reads %0d, expected 1", d, data));
        read_reg(d, LINK_REG_IRQ_STATUS, data);
        tb_check(data[1], $sformatf("die %0d: IRQ_STATUS reads %h", d, data));
        link_write(d, LINK_REG_IRQ_STATUS, LINK_IRQ_LINK_DOWN);
        wait_cycles(4);
        tb_check((d == 0 ? die_a.irq : die_b.irq) === 1'b0, $sformatf(
                 "die %0d: o_irq still high after LINK_DOWN was cleared", d));
        read_reg(d, REG_LINK_STATUS, data);
        tb_check(!data[4], $sformatf("die %0d: LINK_STATUS reads %h after the link-down", d, data));
        tb_check(
            link_first_slverr[d] < 0 ||
                 link_first_slverr[d] >= link_down_cycle[d] - LINK_IRQ_LATENCY - 1,
            $sformatf(
            "die %0d: SLVERR at cycle %0d, before the link-down at %0d",
            d,
            link_first_slverr[d],
            link_down_cycle[d] - LINK_IRQ_LATENCY
            ));
        tb_check(
            link_first_accept[d] < 0 ||
                 link_first_accept[d] >= link_down_cycle[d] - LINK_IRQ_LATENCY - 1,
            $sformatf(
            "die %0d: subordinate took a transfer at cycle %0d in the retrain, %s %0d",
            d,
            link_first_accept[d],
            "before the link-down at",
            link_down_cycle[d] - LINK_IRQ_LATENCY
            ));
        $display("RESULT retrain_fail die %0d: %0d AXI transactions outstanding at the link-down",
                 d, link_outstanding[d]);
        tb_check(
            link_early_abort[d] < 0 ||
                 link_down_cycle[d] - link_early_abort[d] <= LINK_IRQ_LATENCY + 1,
            $sformatf(
            "die %0d: stream abort beat at cycle %0d, link-down interrupt at %0d",
            d,
            link_early_abort[d],
            link_down_cycle[d]
            ));
      end

      // Down state with the lanes still dead
      wait_cycles(8_000);
      for (int d = 0; d < 2; d++) begin
        tb_check(link_down_messages[d] == 0, $sformatf(
                 "die %0d delivered %0d messages in the down state", d, link_down_messages[d]));
        tb_check(link_down_beats[d] <= 1 && link_down_aborts[d] <= 1, $sformatf(
                 "die %0d delivered %0d stream beats and %0d abort beats in the down state",
                 d,
                 link_down_beats[d],
                 link_down_aborts[d]
                 ));
        tb_check(env.st_model[1-d].rx_pos == 0, $sformatf(
                 "die %0d left a stream frame open after %0d beats in the down state",
                 d,
                 env.st_model[1-d].rx_pos
                 ));
        read_reg(d, REG_AXI_DISCARD, data);
        if (link_outstanding[d] > 0) begin
          tb_check(
              data > 0, $sformatf(
              "die %0d: AXI_DISCARD reads 0 with %0d transactions cut off", d, link_outstanding[d]
              ));
        end
        $display("RESULT retrain_fail die %0d: AXI_DISCARD %0d, %0d messages and %0d %s", d, data,
                 link_down_messages[d], link_down_beats[d] + link_down_aborts[d],
                 "stream beats delivered while down");
        loss_collect_down(d);
      end

      // Lanes restored
      foreach (dead[i]) begin
        u_channel.set_lane_mode(0, dead[i], 0);
        u_channel.set_lane_mode(1, dead[i], 0);
      end
      restored = g_cycle;
      wait_link_up();
      link_messages_strict();
      $display("RESULT retrain_fail link up %0d cycles after the lanes were restored",
               g_cycle - restored);
      check_lane_maps(good);

      // Traffic after the new link-up
      for (int d = 0; d < 2; d++) bytes[d] = user_bytes(d);
      wait_cycles(6_000);
      for (int d = 0; d < 2; d++) begin
        tb_check(user_bytes(d) > bytes[d], $sformatf(
                 "dir %0d: nothing delivered in 6,000 cycles after the link came back", d));
      end
      link_watch = 1'b0;
      gen_stop   = 1'b1;
    end
  join
endtask

// ============================================================================
// Replay timeouts after lost acks
// ============================================================================
// Every flit from die B to die A is broken on the wire, so no ack reaches die
// A. Die A runs with its CRC burst detector off and a replay timeout of 128
// cycles, which gives four expiries in a row in well under LINK_LOCK_EARLIEST
// cycles, before four missed markers could report a lost lock. Die B keeps the
// default of 512 cycles and follows as the partner.
localparam logic [15:0] LINK_REG_REPLAY_TIMEOUT = 16'h0098;
localparam logic [31:0] LINK_TIMERS_SHORT = 32'h0100_0080;
localparam int LINK_TIMEOUT_BURST = 4;
localparam real LINK_ACK_BER = 0.01;

task automatic test_replay_timeout();
  int                 dir;
  bit                 fell;
  int unsigned        falls   [2];
  longint             broken;
  longint             detect;
  logic        [31:0] data;
  logic        [31:0] timeouts[2];

  dir = 1;
  wait_link_up();
  env.watch_stall = 1'b1;
  link_write(0, LINK_REG_CRC_BURST, LINK_BURST_OFF);
  link_write(0, LINK_REG_TIMERS, LINK_TIMERS_SHORT);
  for (int d = 0; d < 2; d++) begin
    link_clear_counters(d);
    read_reg(d, LINK_REG_REPLAY_TIMEOUT, data);
  end

  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(4_000);

      // Break every flit that carries acks to die A
      for (int d = 0; d < 2; d++) falls[d] = env.st[d].link_falls;
      u_channel.set_ber(dir, LINK_ACK_BER);
      broken = g_cycle;
      link_wait_fall(0, falls[0], 20_000, fell);
      u_channel.set_ber(dir, 0.0);
      detect = g_cycle - broken;
      tb_check(fell, "die 0 stayed active with every ack to it broken");

      // Causes on both dies
      if (fell) begin
        tb_check(detect < LINK_LOCK_EARLIEST, $sformatf(
                 "die 0 left the active state %0d cycles after its acks were lost, %s %0d",
                 detect,
                 "lost lock possible from",
                 LINK_LOCK_EARLIEST
                 ));
        check_retrain_cause(0, CAUSE_REPLAY_TIMEOUT, "after its acks were lost");
        link_wait_fall(1, falls[1], 20_000, fell);
        tb_check(fell, "die 1 stayed active after the partner's replay timeouts");
        check_retrain_cause(1, CAUSE_PARTNER, "after the partner's replay timeouts");
      end

      // Return to the active state
      wait_link_up();
      $display("RESULT replay_timeout detect %0d cycles, active again after %0d cycles", detect,
               g_cycle - broken);
      for (int d = 0; d < 2; d++) begin
        read_reg(d, LINK_REG_REPLAY_TIMEOUT, timeouts[d]);
        $display("RESULT replay_timeout die %0d: %0d replay timeouts", d, timeouts[d]);
        read_reg(d, REG_RETRAIN, data);
        tb_check(data == 1, $sformatf(
                 "die %0d: RETRAIN reads %0d after the lost acks, expected 1", d, data));
        read_reg(d, REG_LINK_DOWN, data);
        tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d after the lost acks", d, data));
      end
      tb_check(timeouts[0] >= LINK_TIMEOUT_BURST, $sformatf(
               "die 0: REPLAY_TIMEOUT reads %0d, below the %0d expiries of a burst",
               timeouts[0],
               LINK_TIMEOUT_BURST
               ));

      wait_cycles(4_000);
      gen_stop = 1'b1;
    end
  join
endtask

// ============================================================================
// No framing after a retrain
// ============================================================================
// After a software retrain of die A, every lane from die A to die B carries
// random bit errors from die B's parameter exchange on. Training on those
// lanes is complete by then, but no marker of die A's flits reaches die B,
// which never frames and must retrain when its frame timeout runs out in the
// active state. Missed markers count only once framed, and the replay timers
// are off on both dies, so no other trigger comes first. Traffic stops for
// longer than the stall limit, so the stall watchdog is off until deliveries
// resume.
localparam int LINK_FRAME_TIMEOUT = 65_536;
localparam real LINK_NOISE_BER = 0.5;
localparam logic [31:0] LINK_TIMERS_DEFAULT = 32'h0100_0200;

task automatic test_no_framing();
  int                 dir;
  bit                 error;
  bit                 fell;
  int unsigned        falls     [2];
  longint             start;
  longint             active_at;
  longint             detect;
  logic        [31:0] data;
  logic        [31:0] status;

  dir = 0;
  wait_link_up();
  env.watch_stall = 1'b1;
  for (int d = 0; d < 2; d++) begin
    link_write(d, LINK_REG_TIMERS, LINK_REPLAY_TIMER_OFF);
    link_clear_counters(d);
  end

  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(4_000);
      env.watch_stall = 1'b0;
      for (int d = 0; d < 2; d++) falls[d] = env.st[d].link_falls;
      env.apb[0].write(REG_CTRL, CTRL_RESET | CTRL_SW_RETRAIN, error);
      tb_check(!error, "CTRL write refused");
      for (int d = 0; d < 2; d++) begin
        link_wait_fall(d, falls[d], 20_000, fell);
        tb_check(fell, $sformatf("die %0d stayed active after a software retrain", d));
      end

      // Break the wire at die B's parameter exchange
      start  = g_cycle;
      status = '0;
      while (int'(status[3:0]) != int'(LT_PARAM) && int'(status[3:0]) != int'(LT_ACTIVE) &&
             g_cycle - start < 200_000) begin
        read_reg(1, REG_LINK_STATUS, status);
      end
      tb_check(int'(status[3:0]) == int'(LT_PARAM), $sformatf(
               "die 1: LINK_STATUS reads %h while waiting for its parameter exchange", status));
      u_channel.set_ber(dir, LINK_NOISE_BER);

      // Active without framing until the frame timeout
      while (!env.st[1].link_up && g_cycle - start < 200_000) @(posedge clk);
      tb_check(env.st[1].link_up, "die 1 did not return to the active state");
      active_at = g_cycle;
      falls[0]  = env.st[0].link_falls;
      falls[1]  = env.st[1].link_falls;
      link_wait_fall(1, falls[1], LINK_FRAME_TIMEOUT + 20_000, fell);
      u_channel.set_ber(dir, 0.0);
      detect = g_cycle - active_at;
      tb_check(fell, "die 1 stayed active without framing");

      // Causes on both dies
      if (fell) begin
        tb_check(detect >= LINK_FRAME_TIMEOUT - 16 && detect <= LINK_FRAME_TIMEOUT + 64, $sformatf(
                 "die 1 left the active state %0d cycles after entering it, %s %0d",
                 detect,
                 "frame timeout",
                 LINK_FRAME_TIMEOUT
                 ));
        check_retrain_cause(1, CAUSE_NO_FRAMING, "without framing");
        link_wait_fall(0, falls[0], 20_000, fell);
        tb_check(fell, "die 0 stayed active after the partner's frame timeout");
        check_retrain_cause(0, CAUSE_PARTNER, "after the partner's frame timeout");
      end

      // Watchdog again once deliveries resume
      wait_link_up();
      start = g_cycle;
      while (env.last_progress < start && g_cycle - start < 20_000) @(posedge clk);
      tb_check(env.last_progress >= start, "no delivery in 20,000 cycles after the link came back");
      env.watch_stall = 1'b1;
      $display("RESULT no_framing detect %0d cycles after the entry to the active state", detect);
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_RETRAIN, data);
        $display("RESULT no_framing die %0d: %0d retrains", d, data);
        tb_check(
            data == 2, $sformatf(
            "die %0d: RETRAIN reads %0d after the software retrain and the frame timeout", d, data
            ));
        read_reg(d, REG_LINK_DOWN, data);
        tb_check(data == 0, $sformatf("die %0d: LINK_DOWN reads %0d without framing", d, data));
        link_write(d, LINK_REG_TIMERS, LINK_TIMERS_DEFAULT);
      end

      wait_cycles(4_000);
      gen_stop = 1'b1;
    end
  join
endtask
