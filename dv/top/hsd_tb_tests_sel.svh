// ============================================================================
// hsd_tb_tests_sel.svh : selective replay and replay mode tests
// ============================================================================

// --------------------------------------------------------------------------
// Registers and limits
// --------------------------------------------------------------------------
localparam logic [31:0] SEL_CTRL_ENABLE = 32'h0000_0100;
localparam int SEL_STATUS_MODE = 12;

// Counters read by these tests, in the order of their table
localparam int SEL_NUM_COUNTERS = 11;
localparam int SEL_CNT_CRC_ERR = 0;
localparam int SEL_CNT_NAK_SENT = 1;
localparam int SEL_CNT_NAK_RCVD = 2;
localparam int SEL_CNT_REPLAY = 3;
localparam int SEL_CNT_REPLAY_TIMEOUT = 4;
localparam int SEL_CNT_RETRAIN = 5;
localparam int SEL_CNT_LINK_DOWN = 6;
localparam int SEL_CNT_SEL_NAK_SENT = 7;
localparam int SEL_CNT_SEL_NAK_RCVD = 8;
localparam int SEL_CNT_RETRANSMIT = 9;
localparam int SEL_CNT_FALLBACK = 10;

localparam logic [15:0] SEL_COUNTER_ADDR[SEL_NUM_COUNTERS] = '{
    16'h0080,
    16'h008C,
    16'h0090,
    16'h0094,
    16'h0098,
    16'h009C,
    16'h00A4,
    16'h00C0,
    16'h00C4,
    16'h00C8,
    16'h00CC
};

// Aim kinds of the channel model
localparam int SEL_AIM_NEW = 0;
localparam int SEL_AIM_DATA = 1;
localparam int SEL_AIM_NULL = 2;
localparam int SEL_AIM_RETX = 3;
localparam int SEL_AIM_SEL_NAK = 4;

// A hit flit is resent within a few round trips, or after the NAK timer
// (256 cycles) and a round trip when its NAK or retransmission was lost.
localparam int SEL_HIT_LIMIT = 6_000;
localparam int SEL_RESEND_LIMIT = 3_000;
localparam int SEL_ROUNDS = 4;
localparam int SEL_RETRAIN_ROUNDS = 4;
localparam int SEL_SETTLE_CYCLES = 2_000;

// Under saturation the accepted backlog drains at one flit per 4 cycles and
// is about one round trip (12 to 16 flits) long, so a retrain must start
// within this many cycles of the retransmission to meet it.
localparam int SEL_BACKLOG_CYCLES = 64;
localparam int SEL_RETRAIN_DELAY_MAX = 24;

// --------------------------------------------------------------------------
// Replay mode of each die
// --------------------------------------------------------------------------
// +SEL_OFF=A, B or AB clears CTRL.SEL_ENABLE on those dies right after the
// first reset, long before the parameter exchange. Every CTRL write of the
// testbench is followed, so the mode expected from the next link-up is the
// AND of both enables as written, and a die reset sets its enable again.
bit          sel_enable      [2] = '{1'b1, 1'b1};
bit          sel_mode = 1'b1;
bit          sel_forced;
int unsigned sel_resets_seen [2];
bit          sel_up_prev     [2];

function automatic bit sel_mode_expected();
  return sel_mode;
endfunction

function automatic void sel_snoop_write(input int d, input logic psel, input logic penable,
                                        input logic pwrite, input logic [15:0] paddr,
                                        input logic [31:0] pwdata, input logic [3:0] pstrb,
                                        input logic pready, input logic pslverr);
  if (!(psel && penable && pwrite && pready === 1'b1 && pslverr === 1'b0) || !pstrb[1]) return;
  if (paddr == REG_CTRL) sel_enable[d] = pwdata[8];
  else if (paddr == (REMOTE_WINDOW | REG_CTRL)) sel_enable[1-d] = pwdata[8];
endfunction

always @(posedge clk) begin
  if (env != null) begin
    for (int d = 0; d < 2; d++) begin
      if (env.st[d].resets != sel_resets_seen[d]) begin
        sel_resets_seen[d] = env.st[d].resets;
        sel_enable[d] = 1'b1;
      end
    end
    sel_snoop_write(0, apb_a.psel, apb_a.penable, apb_a.pwrite, apb_a.paddr, apb_a.pwdata,
                    apb_a.pstrb, apb_a.pready, apb_a.pslverr);
    sel_snoop_write(1, apb_b.psel, apb_b.penable, apb_b.pwrite, apb_b.paddr, apb_b.pwdata,
                    apb_b.pstrb, apb_b.pready, apb_b.pslverr);

    // The monitor takes the new mode before the first flit of the new stream
    if ((env.st[0].link_up && !sel_up_prev[0]) || (env.st[1].link_up && !sel_up_prev[1])) begin
      if (!(sel_up_prev[0] || sel_up_prev[1])) begin
        sel_mode = sel_enable[0] && sel_enable[1];
        sel_monitor_mode();
      end
    end
    for (int d = 0; d < 2; d++) sel_up_prev[d] = env.st[d].link_up;
  end
end

// CTRL at its reset value apart from this die's SEL_ENABLE
function automatic logic [31:0] sel_ctrl(input int d);
  return sel_enable[d] ? CTRL_RESET : (CTRL_RESET & ~SEL_CTRL_ENABLE);
endfunction

function automatic void sel_monitor_mode();
  for (int dir = 0; dir < 2; dir++) u_channel.set_monitor_sel(dir, sel_mode_expected());
endfunction

task automatic sel_write_ctrl(input int d, input logic [31:0] value);
  bit error;
  env.apb[d].write(REG_CTRL, value, error);
  tb_check(!error, $sformatf("die %0d: CTRL write of %h refused", d, value));
endtask

task automatic sel_setup();
  string dies;
  if (!$value$plusargs("SEL_OFF=%s", dies)) return;
  sel_forced = 1'b1;
  for (int i = 0; i < dies.len(); i++) begin
    if (dies[i] == "A") sel_enable[0] = 1'b0;
    else if (dies[i] == "B") sel_enable[1] = 1'b0;
    else $fatal(1, "+SEL_OFF=%s names a die other than A or B", dies);
  end
  tb_note($sformatf("SEL_ENABLE %0b on die A, %0b on die B", sel_enable[0], sel_enable[1]));
  sel_mode = sel_enable[0] && sel_enable[1];
  wait_configured();
  sel_monitor_mode();
  for (int d = 0; d < 2; d++) begin
    if (sel_enable[d]) continue;
    while (!env.st[d].rst_pre) @(posedge clk);
    sel_write_ctrl(d, sel_ctrl(d));
  end
endtask

// CTRL.SEL_ENABLE and LINK_STATUS.SEL_MODE of both dies
task automatic sel_check_mode(input string when);
  logic [31:0] data;
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_CTRL, data);
    tb_check(data[8] == sel_enable[d], $sformatf(
             "die %0d: CTRL reads %h %s, SEL_ENABLE expected %0b", d, data, when, sel_enable[d]));
    read_reg(d, REG_LINK_STATUS, data);
    tb_check(data[SEL_STATUS_MODE] == sel_mode_expected(), $sformatf(
             "die %0d: LINK_STATUS reads %h %s, SEL_MODE expected %0b",
             d,
             data,
             when,
             sel_mode_expected()
             ));
  end
endtask

// End of a test run with +SEL_OFF
task automatic sel_finish();
  sel_check_mode("at the end of the test");
  if (!sel_mode_expected()) begin
    for (int dir = 0; dir < 2; dir++) begin
      tb_check(u_channel.mon_sel_naks[dir] == 0 && u_channel.mon_retransmits[dir] == 0, $sformatf(
               "dir %0d: %0d selective NAKs and %0d retransmissions on the wire in go-back-N mode",
               dir,
               u_channel.mon_sel_naks[dir],
               u_channel.mon_retransmits[dir]
               ));
    end
  end
endtask

// --------------------------------------------------------------------------
// Counters against the wire
// --------------------------------------------------------------------------
longint unsigned sel_count    [2][SEL_NUM_COUNTERS];
longint unsigned sel_wire_base[2][               4];

function automatic longint unsigned sel_wire(input int dir, input int what);
  case (what)
    0:       return u_channel.mon_naks[dir];
    1:       return u_channel.mon_sel_naks[dir];
    2:       return u_channel.mon_sel_clean[dir];
    default: return u_channel.mon_retransmits[dir];
  endcase
endfunction

task automatic sel_counters_read();
  logic [31:0] data;
  for (int d = 0; d < 2; d++) begin
    for (int c = 0; c < SEL_NUM_COUNTERS; c++) begin
      read_reg(d, SEL_COUNTER_ADDR[c], data);
      sel_count[d][c] += data;
    end
  end
endtask

// Clears the counters and takes the wire counts as the base
task automatic sel_counters_start();
  sel_counters_read();
  for (int d = 0; d < 2; d++) begin
    for (int c = 0; c < SEL_NUM_COUNTERS; c++) sel_count[d][c] = 0;
    for (int w = 0; w < 4; w++) sel_wire_base[d][w] = sel_wire(d, w);
  end
endtask

// Every NAK that die d sent is on the wire of direction d, and the partner
// received exactly those that the wire left intact. The wire must be quiet,
// with no random errors since the start. Retransmissions are compared only
// where no go-back-N replay can have begun with a flit that a selective NAK
// had named, which the wire cannot tell from a retransmission.
task automatic sel_counters_check(input string what, input bit exact_retx);
  longint unsigned on_wire[4];
  sel_counters_read();
  for (int d = 0; d < 2; d++) begin
    for (int w = 0; w < 4; w++) on_wire[w] = sel_wire(d, w) - sel_wire_base[d][w];
    $display(
        "RESULT %s die %0d: CRC_ERR %0d, NAK_SENT %0d, SEL_NAK_SENT %0d, SEL_NAK_RCVD %0d, RETRANSMIT %0d, REPLAY %0d, REPLAY_TIMEOUT %0d, FALLBACK %0d, RETRAIN %0d",
        what, d, sel_count[d][SEL_CNT_CRC_ERR], sel_count[d][SEL_CNT_NAK_SENT],
        sel_count[d][SEL_CNT_SEL_NAK_SENT], sel_count[d][SEL_CNT_SEL_NAK_RCVD],
        sel_count[d][SEL_CNT_RETRANSMIT], sel_count[d][SEL_CNT_REPLAY],
        sel_count[d][SEL_CNT_REPLAY_TIMEOUT], sel_count[d][SEL_CNT_FALLBACK],
        sel_count[d][SEL_CNT_RETRAIN]);
    tb_check(sel_count[d][SEL_CNT_NAK_SENT] == on_wire[0], $sformatf(
             "%s: die %0d NAK_SENT reads %0d, the wire carried %0d NAKs",
             what,
             d,
             sel_count[d][SEL_CNT_NAK_SENT],
             on_wire[0]
             ));
    tb_check(sel_count[d][SEL_CNT_SEL_NAK_SENT] == on_wire[1], $sformatf(
             "%s: die %0d SEL_NAK_SENT reads %0d, the wire carried %0d selective NAKs",
             what,
             d,
             sel_count[d][SEL_CNT_SEL_NAK_SENT],
             on_wire[1]
             ));
    tb_check(sel_count[1-d][SEL_CNT_SEL_NAK_RCVD] == on_wire[2], $sformatf(
             "%s: die %0d SEL_NAK_RCVD reads %0d, %0d selective NAKs reached it intact",
             what,
             1 - d,
             sel_count[1-d][SEL_CNT_SEL_NAK_RCVD],
             on_wire[2]
             ));
    if (exact_retx) begin
      tb_check(sel_count[d][SEL_CNT_RETRANSMIT] == on_wire[3], $sformatf(
               "%s: die %0d RETRANSMIT reads %0d, the wire carried %0d retransmissions",
               what,
               d,
               sel_count[d][SEL_CNT_RETRANSMIT],
               on_wire[3]
               ));
    end
    tb_check(sel_count[d][SEL_CNT_LINK_DOWN] == 0, $sformatf(
             "%s: die %0d LINK_DOWN reads %0d", what, d, sel_count[d][SEL_CNT_LINK_DOWN]));
    if (!sel_mode_expected()) begin
      tb_check(
          sel_count[d][SEL_CNT_SEL_NAK_SENT] == 0 && sel_count[d][SEL_CNT_SEL_NAK_RCVD] == 0 &&
              sel_count[d][SEL_CNT_RETRANSMIT] == 0 && sel_count[d][SEL_CNT_FALLBACK] == 0,
          $sformatf("%s: die %0d counts selective recovery in go-back-N mode", what, d));
    end
  end
endtask

// --------------------------------------------------------------------------
// Flits on the wire
// --------------------------------------------------------------------------
// A data flit whose number is not the monitor's next new number before it is
// a resend. Clean resends are counted per number, and those that the monitor
// took as selective retransmissions apart.
longint unsigned sel_flits_seen   [2];
bit              sel_next_known   [2];
int              sel_next_new     [2];
longint unsigned sel_retx_seen    [2];
bit              sel_resending    [2];
int unsigned     sel_clean_resends[2] [256];
int unsigned     sel_clean_retx   [2] [256];
int unsigned     sel_nak_first    [2];
int unsigned     sel_nak_in_replay[2];
int unsigned     sel_sel_in_replay[2];

function automatic void sel_observe(input int dir);
  flit_hdr_t hdr;
  bit        hit;
  bit        retx;
  int        seq;
  hdr = flit_hdr_t'(u_channel.mon_last_flit[dir][8*240+:32]);
  hit = u_channel.mon_last_hit[dir];
  seq = int'(hdr.seq);
  retx = u_channel.mon_retransmits[dir] != sel_retx_seen[dir];
  sel_retx_seen[dir] = u_channel.mon_retransmits[dir];

  if (hdr.is_data) sel_resending[dir] = sel_next_known[dir] && seq != sel_next_new[dir];
  sel_next_known[dir] = u_channel.mon[dir].seq_known;
  sel_next_new[dir]   = u_channel.mon[dir].next_new;
  if (hdr.is_data && sel_resending[dir] && !hit) begin
    sel_clean_resends[dir][seq]++;
    if (retx) sel_clean_retx[dir][seq]++;
  end

  // NAKs in this direction are about the flits of the other one
  if (hdr.nak && !hit) begin
    if (hdr.sel && !hdr.ack_valid) sel_nak_first[dir]++;
    if (sel_resending[1-dir] && !sel_lone_retx(1 - dir)) begin
      sel_nak_in_replay[dir]++;
      if (hdr.sel) sel_sel_in_replay[dir]++;
    end
  end
endfunction

// The last resend of the direction was a lone retransmission, not a replay
function automatic bit sel_lone_retx(input int dir);
  return u_channel.mon[dir].retx_valid;
endfunction

always @(negedge clk) begin
  if (env != null) begin
    for (int dir = 0; dir < 2; dir++) begin
      if (u_channel.mon_flits[dir] != sel_flits_seen[dir]) begin
        sel_flits_seen[dir] = u_channel.mon_flits[dir];
        sel_observe(dir);
      end
    end
  end
end

function automatic void sel_watch(input int dir, input int seq);
  sel_clean_resends[dir][seq] = 0;
  sel_clean_retx[dir][seq]    = 0;
endfunction

// Arms one aimed error and waits for its hit
task automatic sel_aim(input int dir, input int kind, input int seq, output bit hit,
                       output int hit_seq);
  longint unsigned hits;
  longint          start;
  hits  = u_channel.aim_hits[dir];
  start = g_cycle;
  u_channel.aim_flit(dir, kind, seq);
  while (u_channel.aim_hits[dir] == hits && g_cycle - start < SEL_HIT_LIMIT) @(posedge clk);
  hit = (u_channel.aim_hits[dir] != hits);
  if (!hit) u_channel.aim_cancel(dir);
  hit_seq = int'(u_channel.aim_hit_hdr[dir].seq);
  tb_check(hit, $sformatf(
           "dir %0d: no flit of aim kind %0d (number %0d) within %0d cycles",
           dir,
           kind,
           seq,
           SEL_HIT_LIMIT
           ));
endtask

// Waits for a clean resend of flit seq, and tells whether it was a
// selective retransmission
task automatic sel_wait_resend(input int dir, input int seq, output bit resent, output bit retx);
  longint start;
  start = g_cycle;
  while (sel_clean_resends[dir][seq] == 0 && g_cycle - start < SEL_RESEND_LIMIT) @(posedge clk);
  resent = (sel_clean_resends[dir][seq] != 0);
  retx   = (sel_clean_retx[dir][seq] != 0);
  tb_check(resent, $sformatf(
           "dir %0d: flit %0d was hit and not resent intact within %0d cycles",
           dir,
           seq,
           SEL_RESEND_LIMIT
           ));
endtask

// One message from die d, delivered before the next one is sent
task automatic sel_send_message(input int d);
  int unsigned delivered_at_start;
  longint      start;
  delivered_at_start = 0;
  for (int c = 0; c < 4; c++) delivered_at_start += env.msg_model[d].delivered[c];
  env.msg[d].push(2'($urandom_range(3)));
  start = g_cycle;
  forever begin
    int unsigned now;
    now = 0;
    for (int c = 0; c < 4; c++) now += env.msg_model[d].delivered[c];
    if (now != delivered_at_start || g_cycle - start >= SEL_RESEND_LIMIT) break;
    @(posedge clk);
  end
endtask

task automatic sel_wait_quiet();
  wait_idle(100_000);
  wait_cycles(SEL_SETTLE_CYCLES);
endtask

// ============================================================================
// Aimed errors: the retransmission, the selective NAK and the last flit
// ============================================================================
// Sparse rounds send one message at a time, so a receiver holds only what
// the hit flit leaves and the NAK timer resends the selective NAK. Saturated
// rounds overflow the reorder window first, so recovery falls back to
// go-back-N.

// One round: a new flit of direction dir is hit, then the flit named by
// `second` (its retransmission, or the selective NAK that asks for it)
task automatic sel_aim_round(input int dir, input int second, input bit sparse,
                             output bit retx_path);
  bit hit;
  bit resent;
  int seq;
  int unused;
  fork
    begin
      sel_aim(dir, SEL_AIM_NEW, -1, hit, seq);
      if (hit) begin
        sel_watch(dir, seq);
        if (second == SEL_AIM_RETX) sel_aim(dir, SEL_AIM_RETX, seq, hit, unused);
        else sel_aim(1 - dir, SEL_AIM_SEL_NAK, -1, hit, unused);
        sel_watch(dir, seq);
        sel_wait_resend(dir, seq, resent, retx_path);
      end
    end
    if (sparse) sel_send_message(dir);
  join
  if (sparse) sel_wait_quiet();
endtask

task automatic test_sel_aim(input int second);
  bit          retx_path;
  int unsigned retx_rounds;
  int unsigned fallbacks;
  int unsigned per_round;
  string       name;
  name              = (second == SEL_AIM_RETX) ? "aim_retx" : "aim_nak";
  per_round         = (second == SEL_AIM_RETX) ? 2 : 1;
  cfg.error_percent = 0;
  wait_link_up();
  env.watch_stall = 1'b1;
  sel_check_mode("after link-up");
  sel_counters_start();

  // Sparse: the hole is found from null flits and closed by the NAK timer
  retx_rounds = 0;
  for (int round = 0; round < SEL_ROUNDS; round++) begin
    for (int dir = 0; dir < 2; dir++) begin
      sel_aim_round(dir, second, 1'b1, retx_path);
      if (retx_path) retx_rounds++;
    end
  end
  sel_counters_check({name, "_sparse"}, 1'b1);
  tb_check(retx_rounds == 2 * SEL_ROUNDS, $sformatf(
           "%s: %0d of %0d sparse rounds recovered by a selective retransmission",
           name,
           retx_rounds,
           2 * SEL_ROUNDS
           ));
  for (int d = 0; d < 2; d++) begin
    tb_check(sel_count[d][SEL_CNT_FALLBACK] == 0 && sel_count[d][SEL_CNT_REPLAY] == 0, $sformatf(
             "%s: die %0d fell back %0d times and replayed %0d times in sparse rounds",
             name,
             d,
             sel_count[d][SEL_CNT_FALLBACK],
             sel_count[d][SEL_CNT_REPLAY]
             ));
    tb_check(sel_count[d][SEL_CNT_RETRANSMIT] == per_round * SEL_ROUNDS, $sformatf(
             "%s: die %0d RETRANSMIT reads %0d after %0d sparse rounds of %0d retransmissions",
             name,
             d,
             sel_count[d][SEL_CNT_RETRANSMIT],
             SEL_ROUNDS,
             per_round
             ));
  end

  // Saturated
  sel_counters_start();
  saturate();
  cfg.max_len = 63;
  retx_rounds = 0;
  fork
    saturate_traffic();
    begin
      wait_cycles(3_000);
      for (int round = 0; round < SEL_ROUNDS; round++) begin
        for (int dir = 0; dir < 2; dir++) begin
          sel_aim_round(dir, second, 1'b0, retx_path);
          if (retx_path) retx_rounds++;
          wait_cycles(SEL_SETTLE_CYCLES);
        end
      end
      gen_stop = 1'b1;
    end
  join
  sel_wait_quiet();
  sel_counters_check({name, "_saturated"}, 1'b0);
  fallbacks = 0;
  for (int d = 0; d < 2; d++) fallbacks += sel_count[d][SEL_CNT_FALLBACK];
  $display("RESULT %s saturated: %0d of %0d rounds closed by a retransmission, %0d fallbacks",
           name, retx_rounds, 2 * SEL_ROUNDS, fallbacks);
  tb_check(fallbacks > 0, $sformatf(
           "%s: no fallback in %0d saturated rounds with the second flit lost", name, 2 * SEL_ROUNDS
           ));
endtask

// The last data flit of a burst and the null flit after it are hit, so the
// receiver finds the hole only from a later null flit.
task automatic sel_last_round(input int dir, output bit qualified);
  bit              hit;
  bit              resent;
  bit              retx;
  int              seq;
  int              unused;
  longint unsigned data_flit;
  longint unsigned data_count;
  qualified = 1'b0;
  fork
    begin
      sel_aim(dir, SEL_AIM_NEW, -1, hit, seq);
      data_flit  = u_channel.aim_hit_flit[dir];
      data_count = u_channel.mon_data_flits[dir];
      sel_watch(dir, seq);
      if (hit) sel_aim(dir, SEL_AIM_NULL, -1, hit, unused);
      if (hit) begin
        sel_wait_resend(dir, seq, resent, retx);
        qualified = u_channel.aim_hit_flit[dir] == data_flit + 1 &&
            u_channel.mon_data_flits[dir] == data_count + 1;
        if (qualified) begin
          tb_check(retx, $sformatf(
                   "dir %0d: lost last flit %0d was resent by a replay, not retransmitted", dir, seq
                   ));
        end
      end
    end
    sel_send_message(dir);
  join
  sel_wait_quiet();
endtask

// A message whose packet is split over two flits leaves a data flit behind
// the hit one, so rounds repeat until enough of them lost a last flit.
task automatic test_sel_aim_last();
  bit          qualified;
  int unsigned count     [2];
  int unsigned attempts;
  cfg.error_percent = 0;
  wait_link_up();
  env.watch_stall = 1'b1;
  sel_check_mode("after link-up");
  sel_counters_start();
  for (int dir = 0; dir < 2; dir++) begin
    count[dir] = 0;
    attempts   = 0;
    while (count[dir] < SEL_ROUNDS && attempts < 4 * SEL_ROUNDS) begin
      sel_last_round(dir, qualified);
      if (qualified) count[dir]++;
      attempts++;
    end
    $display(
        "RESULT aim_last dir %0d: %0d of %0d rounds lost a last flit and the null flit after it",
        dir, count[dir], attempts);
    tb_check(count[dir] == SEL_ROUNDS, $sformatf(
             "aim_last: dir %0d lost a last flit and the null flit after it in %0d of %0d rounds",
             dir,
             count[dir],
             attempts
             ));
  end
  sel_counters_check("aim_last", 1'b1);
  for (int d = 0; d < 2; d++) begin
    tb_check(sel_count[d][SEL_CNT_FALLBACK] == 0 && sel_count[d][SEL_CNT_REPLAY] == 0, $sformatf(
             "aim_last: die %0d fell back %0d times and replayed %0d times",
             d,
             sel_count[d][SEL_CNT_FALLBACK],
             sel_count[d][SEL_CNT_REPLAY]
             ));
  end
endtask

// ============================================================================
// First data flit after link-up and after a retrain
// ============================================================================
// Traffic stops before the retrain, so the first data flit after it is new
// and its loss leaves a real hole at the receiver.
task automatic sel_first_dir(input int dir, output bit hit, output int seq, output bit resent,
                             output bit retx);
  longint unsigned hits;
  longint          start;
  hits   = u_channel.aim_hits[dir];
  resent = 1'b0;
  retx   = 1'b0;
  u_channel.aim_flit(dir, SEL_AIM_DATA, -1);
  if (!(env.st[0].link_up && env.st[1].link_up)) wait_link_up();
  start = g_cycle;
  while (u_channel.aim_hits[dir] == hits && g_cycle - start < SEL_HIT_LIMIT) @(posedge clk);
  hit = (u_channel.aim_hits[dir] != hits);
  seq = int'(u_channel.aim_hit_hdr[dir].seq);
  tb_check(hit, $sformatf("dir %0d: no data flit in %0d cycles after link-up", dir, SEL_HIT_LIMIT));
  if (hit) sel_wait_resend(dir, seq, resent, retx);
  else u_channel.aim_cancel(dir);
endtask

task automatic sel_first_round(input string when);
  bit          hit   [2];
  bit          resent[2];
  bit          retx  [2];
  int          seq   [2];
  int unsigned naks  [2];
  for (int dir = 0; dir < 2; dir++) naks[dir] = sel_nak_first[1-dir];
  fork
    sel_first_dir(0, hit[0], seq[0], resent[0], retx[0]);
    sel_first_dir(1, hit[1], seq[1], resent[1], retx[1]);
    begin
      if (!(env.st[0].link_up && env.st[1].link_up)) wait_link_up();
      wait_cycles(200);
      for (int i = 0; i < 3; i++) begin
        env.msg[0].push(2'($urandom_range(3)));
        env.msg[1].push(2'($urandom_range(3)));
        wait_cycles(100);
      end
    end
  join
  for (int dir = 0; dir < 2; dir++) begin
    if (!hit[dir] || !resent[dir]) continue;
    $display("RESULT first_flit %s dir %0d: flit %0d hit, resent by %s", when, dir, seq[dir],
             retx[dir] ? "a retransmission" : "a replay");
    tb_check(retx[dir], $sformatf(
             "dir %0d: first data flit %0d %s was resent by a replay, not retransmitted",
             dir,
             seq[dir],
             when
             ));
  end
  if (when == "after link-up") begin
    for (int dir = 0; dir < 2; dir++) begin
      tb_check(seq[dir] == 0, $sformatf(
               "dir %0d: first data flit after link-up is %0d", dir, seq[dir]));
      tb_check(sel_nak_first[1-dir] > naks[dir], $sformatf(
               "dir %0d: no selective NAK without a valid ack came back for flit 0", dir));
    end
  end
  sel_wait_quiet();
endtask

task automatic test_sel_first();
  bit          fell;
  int          die;
  int unsigned falls[2];
  cfg.error_percent = 0;
  while (!(env.st[0].rst_pre && env.st[1].rst_pre)) @(posedge clk);
  wait_cycles(8);
  sel_counters_start();
  sel_first_round("after link-up");
  env.watch_stall = 1'b1;
  sel_check_mode("after link-up");

  for (int round = 0; round < 2; round++) begin
    die = round;
    for (int d = 0; d < 2; d++) falls[d] = env.st[d].link_falls;
    sel_write_ctrl(die, sel_ctrl(die) | CTRL_SW_RETRAIN);
    for (int d = 0; d < 2; d++) begin
      link_wait_fall(d, falls[d], 20_000, fell);
      tb_check(fell, $sformatf("die %0d stayed active after a software retrain", d));
    end
    while (u_channel.mon[0].state != 0 || u_channel.mon[1].state != 0) @(posedge clk);
    sel_first_round($sformatf("after retrain %0d", round));
  end
  sel_counters_check("first_flit", 1'b1);
  for (int d = 0; d < 2; d++) begin
    tb_check(sel_count[d][SEL_CNT_FALLBACK] == 0, $sformatf(
             "first_flit: die %0d fell back %0d times", d, sel_count[d][SEL_CNT_FALLBACK]));
  end
endtask

// ============================================================================
// Sequence wrap during recovery
// ============================================================================
// Flits 254 and 0 are hit on their first transmission, and 254 again when it
// is resent, so the held flits and both holes span the wrap.
task automatic test_sel_wrap();
  bit              resent;
  bit              retx;
  longint unsigned hits;
  longint          start;
  cfg.error_percent = 0;
  wait_link_up();
  env.watch_stall = 1'b1;
  sel_check_mode("after link-up");
  sel_counters_start();
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      for (int lap = 0; lap < 2; lap++) begin
        for (int dir = 0; dir < 2; dir++) begin
          wait_data_flit(dir, 240);
          sel_watch(dir, 254);
          sel_watch(dir, 0);
          hits = u_channel.aim_hits[dir];
          u_channel.aim_flit(dir, SEL_AIM_NEW, 254);
          u_channel.aim_flit(dir, SEL_AIM_NEW, 0);
          u_channel.aim_flit(dir, sel_mode_expected() ? SEL_AIM_RETX : SEL_AIM_DATA, 254);
          start = g_cycle;
          while (u_channel.aim_hits[dir] < hits + 3 && g_cycle - start < SEL_HIT_LIMIT) begin
            @(posedge clk);
          end
          tb_check(u_channel.aim_hits[dir] == hits + 3, $sformatf(
                   "dir %0d: %0d of the 3 aimed errors around the wrap hit",
                   dir,
                   u_channel.aim_hits[dir] - hits
                   ));
          u_channel.aim_cancel(dir);
          sel_wait_resend(dir, 254, resent, retx);
          sel_wait_resend(dir, 0, resent, retx);
          $display("RESULT wrap lap %0d dir %0d: flit 254 resent %0d times, flit 0 %0d times", lap,
                   dir, sel_clean_resends[dir][254], sel_clean_resends[dir][0]);
        end
      end
      wait_cycles(SEL_SETTLE_CYCLES);
      gen_stop = 1'b1;
    end
  join
  sel_wait_quiet();
  sel_counters_check("wrap", 1'b0);
endtask

// ============================================================================
// Errors and a software retrain under saturation
// ============================================================================
// A new flit is hit, and a retrain is started a few cycles after it is
// resent, while the receiver still releases what that resend let it accept.
// After the retrain the flit that the monitor's receiver expects next is hit
// again inside the replay, so a NAK arrives while the replay runs.
task automatic test_sel_retrain();
  bit          hit;
  bit          fell;
  bit          resent;
  bit          retx;
  int          seq;
  int          dir;
  int          die;
  int          delay;
  int          target;
  int unsigned falls     [2];
  longint      resend_at;
  longint      fall_at;
  int unsigned in_replay;
  saturate();
  cfg.max_len = 63;
  wait_link_up();
  env.watch_stall = 1'b1;
  sel_check_mode("after link-up");
  sel_counters_start();
  fork
    saturate_traffic();
    begin
      wait_cycles(3_000);
      for (int round = 0; round < SEL_RETRAIN_ROUNDS; round++) begin
        dir   = round % 2;
        die   = $urandom_range(1);
        delay = $urandom_range(SEL_RETRAIN_DELAY_MAX);

        sel_aim(dir, SEL_AIM_NEW, -1, hit, seq);
        if (!hit) continue;
        sel_watch(dir, seq);
        sel_wait_resend(dir, seq, resent, retx);
        resend_at = g_cycle;
        wait_cycles(delay);
        for (int d = 0; d < 2; d++) falls[d] = env.st[d].link_falls;
        sel_write_ctrl(die, sel_ctrl(die) | CTRL_SW_RETRAIN);
        link_wait_fall(die, falls[die], 2_000, fell);
        fall_at = g_cycle;
        tb_check(fell, $sformatf("die %0d stayed active after a software retrain", die));
        $display(
            "RESULT retrain round %0d: flit %0d of dir %0d resent by %s, die %0d retrains %0d cycles later",
            round, seq, dir, retx ? "a retransmission" : "a replay", die, fall_at - resend_at);
        tb_check(fall_at - resend_at <= SEL_BACKLOG_CYCLES, $sformatf(
                 "round %0d: retrain started %0d cycles after the resend, backlog gone after %0d",
                 round,
                 fall_at - resend_at,
                 SEL_BACKLOG_CYCLES
                 ));

        // Hit inside the replay after the retrain
        while (u_channel.mon[0].state != 0 || u_channel.mon[1].state != 0) @(posedge clk);
        target = u_channel.mon[dir].rx_expected & 255;
        for (int k = 0; k < 2; k++) begin
          if (u_channel.seq_diff(u_channel.mon[dir].next_new, target + 3 * k) > 0) begin
            u_channel.aim_flit(dir, SEL_AIM_DATA, (target + 3 * k) & 255);
          end
        end
        wait_link_up();
        wait_cycles(SEL_SETTLE_CYCLES);
        u_channel.aim_cancel(dir);
      end
      gen_stop = 1'b1;
    end
  join
  sel_wait_quiet();
  sel_counters_check("retrain", 1'b0);
  in_replay = sel_nak_in_replay[0] + sel_nak_in_replay[1];
  $display("RESULT retrain: %0d NAKs (%0d selective) arrived while a replay ran", in_replay,
           sel_sel_in_replay[0] + sel_sel_in_replay[1]);
  for (int d = 0; d < 2; d++) begin
    tb_check(sel_count[d][SEL_CNT_RETRAIN] >= SEL_RETRAIN_ROUNDS, $sformatf(
             "retrain: die %0d RETRAIN reads %0d after %0d software retrains",
             d,
             sel_count[d][SEL_CNT_RETRAIN],
             SEL_RETRAIN_ROUNDS
             ));
  end
  tb_check(in_replay > 0, "retrain: no NAK arrived while a replay ran");
endtask

// ============================================================================
// Mode mismatch, then a mode change at a retrain
// ============================================================================
// With +SEL_OFF one die offers no selective replay, so both run go-back-N.
// The die then offers it again, and the next retrain brings both to
// selective mode.
task automatic sel_mismatch_errors(input string what);
  int          unused;
  bit          hit;
  logic [31:0] data;
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(2_000);
      for (int d = 0; d < 2; d++) u_channel.set_flit_error_rate(d, 2.0 * cfg.flit_error_rate);
      wait_cycles(cfg.measure_cycles);
      for (int d = 0; d < 2; d++) u_channel.set_flit_error_rate(d, 0.0);
      // Aimed errors spaced wider than the CRC burst window
      for (int round = 0; round < SEL_ROUNDS; round++) begin
        for (int dir = 0; dir < 2; dir++) sel_aim(dir, SEL_AIM_NEW, -1, hit, unused);
        wait_cycles(SEL_SETTLE_CYCLES / 4);
      end
      wait_cycles(SEL_SETTLE_CYCLES);
      gen_stop = 1'b1;
    end
  join
  gen_stop = 1'b0;
  wait_idle(100_000);
  sel_counters_read();
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_LINK_STATUS, data);
    tb_check(sel_count[d][SEL_CNT_RETRAIN] == 0, $sformatf(
             "mismatch %s: die %0d retrained %0d times, last cause %0d",
             what,
             d,
             sel_count[d][SEL_CNT_RETRAIN],
             data[11:8]
             ));
    $display(
        "RESULT mismatch %s die %0d: CRC_ERR %0d, REPLAY %0d, SEL_NAK_SENT %0d, RETRANSMIT %0d, FALLBACK %0d",
        what, d, sel_count[d][SEL_CNT_CRC_ERR], sel_count[d][SEL_CNT_REPLAY],
        sel_count[d][SEL_CNT_SEL_NAK_SENT], sel_count[d][SEL_CNT_RETRANSMIT],
        sel_count[d][SEL_CNT_FALLBACK]);
    if (sel_mode_expected()) begin
      tb_check(sel_count[d][SEL_CNT_RETRANSMIT] > 0, $sformatf(
               "mismatch %s: die %0d never retransmitted in selective mode", what, d));
      tb_check(u_channel.mon_sel_naks[1-d] > 0, $sformatf(
               "mismatch %s: no selective NAK for die %0d on the wire", what, d));
    end else begin
      tb_check(sel_count[d][SEL_CNT_REPLAY] > 0, $sformatf(
               "mismatch %s: die %0d never replayed in go-back-N mode", what, d));
      tb_check(
          sel_count[d][SEL_CNT_SEL_NAK_SENT] == 0 && sel_count[d][SEL_CNT_SEL_NAK_RCVD] == 0 &&
              sel_count[d][SEL_CNT_RETRANSMIT] == 0 && sel_count[d][SEL_CNT_FALLBACK] == 0,
          $sformatf("mismatch %s: die %0d counts selective recovery in go-back-N mode", what, d));
      tb_check(u_channel.mon_sel_naks[d] == 0, $sformatf(
               "mismatch %s: %0d selective NAKs on the wire of dir %0d",
               what,
               u_channel.mon_sel_naks[d],
               d
               ));
    end
  end
endtask

task automatic test_sel_mismatch();
  bit          fell;
  int          off;
  int unsigned falls[2];
  off = sel_enable[0] ? 1 : 0;
  tb_check(sel_forced && sel_enable[off] == 1'b0 && sel_enable[1-off] == 1'b1,
           "mismatch: +SEL_OFF must name exactly one die");
  wait_link_up();
  env.watch_stall = 1'b1;
  sel_check_mode("with one die not offering selective replay");
  sel_counters_start();
  sel_mismatch_errors("go_back_n");

  // Offered again, in effect from the next retrain
  sel_write_ctrl(off, CTRL_RESET);
  sel_check_mode_before_retrain(off);
  for (int d = 0; d < 2; d++) falls[d] = env.st[d].link_falls;
  sel_write_ctrl(1 - off, sel_ctrl(1 - off) | CTRL_SW_RETRAIN);
  for (int d = 0; d < 2; d++) begin
    link_wait_fall(d, falls[d], 20_000, fell);
    tb_check(fell, $sformatf("die %0d stayed active after a software retrain", d));
  end
  wait_link_up();
  sel_check_mode("after the retrain that follows SEL_ENABLE");
  sel_counters_start();
  sel_mismatch_errors("selective");
endtask

// A new SEL_ENABLE leaves the mode alone until the next retrain
task automatic sel_check_mode_before_retrain(input int d);
  logic [31:0] data;
  read_reg(d, REG_LINK_STATUS, data);
  tb_check(!data[SEL_STATUS_MODE], $sformatf(
           "die %0d: LINK_STATUS reads %h, SEL_MODE set before a retrain", d, data));
endtask
