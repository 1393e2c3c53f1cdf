// ============================================================================
// hsd_tb_tests_ctl.svh : reset, remote register and interrupt tests
// ============================================================================

// Interrupt bits
localparam int IRQ_LINK_UP = 0;
localparam int IRQ_LINK_DOWN = 1;
localparam int IRQ_RETRAIN = 2;
localparam int IRQ_TRAIN_FAIL = 3;
localparam int IRQ_CRC_ERR = 4;
localparam int IRQ_SB_GIVE_UP = 5;
localparam int IRQ_REPLAY = 6;
localparam int IRQ_LANE_FAIL = 7;
localparam logic [31:0] IRQ_ALL = 32'h0000_00FF;

// ----------------------------------------------------------------------------
// First transfers after reset
// ----------------------------------------------------------------------------
logic [31:0] first_irq_pattern[2];

// Every fabric port of die d presents a transfer in the cycle after edge
// R+offset. Message egress credits are held back after the initial grant so
// that the count the adapter keeps can be checked exactly. The manager port
// gets no B or R, because nothing it issued survives the reset and it issues
// nothing new before the link is up.
function automatic void arm_first_access(input int d, input int offset);
  hsd_tb_apb_op op;
  env.st[d].first_offset = offset;
  queue_first_cycle_access(d);

  first_irq_pattern[d] = $urandom();
  env.apb[d].first_ops.delete();
  op = new(1'b1, REG_IRQ_ENABLE, first_irq_pattern[d]);
  env.apb[d].first_ops.push_back(op);
  op = new(1'b0, REG_ID, ID_VALUE);
  env.apb[d].first_ops.push_back(op);
  op = new(1'b0, REG_IRQ_ENABLE, first_irq_pattern[d] & IRQ_ALL);
  env.apb[d].first_ops.push_back(op);
  op = new(1'b1, REG_IRQ_ENABLE, 32'h0);
  env.apb[d].first_ops.push_back(op);
  env.apb[d].first_done  = 1'b0;
  env.apb[d].first_armed = 1'b1;

  env.msg[d].first_armed = 1'b1;
  env.msg[d].first_done  = 1'b0;
  for (int c = 0; c < 4; c++) env.msg[d].blocked[c] = 1'b1;

  env.stream[d].first_frame = env.stream[d].make();
  env.stream[d].first_taken = -1;
  tb_note($sformatf("die %0d: first transfers armed for the cycle after edge R+%0d", d, offset));
endfunction

// Partner messages that can still arrive
function automatic int unsigned msg_waiting(input int d, input int c);
  int unsigned count = 0;
  for (int i = 0; i < env.msg_model[1-d].exp_q[c].size(); i++) begin
    if (!env.msg_model[1-d].exp_q[c][i].optional) count++;
  end
  return count;
endfunction

// With credit returns held back, die d must deliver exactly the egress credits
// that it counted and then stop. A delivery beyond them is caught by the agent.
task automatic check_egress_credits(input int d);
  longint start;
  bit     spent;
  start = g_cycle;
  spent = 1'b0;
  while (!spent && g_cycle - start < 30_000) begin
    wait_cycles(16);
    spent = 1'b1;
    for (int c = 0; c < 4; c++) if (env.msg[d].rx_granted[c] != 0) spent = 1'b0;
  end
  wait_cycles(500);
  for (int c = 0; c < 4; c++) begin
    tb_check(env.msg[d].rx_granted[c] == 0 && env.msg[d].received_count[c] > 0, $sformatf(
             "die %0d: class %0d egress credits unused %0d with %0d messages waiting",
             d,
             c,
             env.msg[d].rx_granted[c],
             msg_waiting(
                 d, c
             )
             ));
    tb_check(msg_waiting(d, c) > 0, $sformatf(
             "die %0d: class %0d had no message waiting, so its credit count was not checked", d, c
             ));
  end
  for (int c = 0; c < 4; c++) env.msg[d].blocked[c] = 1'b0;
endtask

task automatic check_first_access(input int d);
  longint        edge_r;
  int            offset;
  int            apb_edge;
  logic   [31:0] data;
  edge_r   = env.reset_end[d] + 1;
  offset   = env.st[d].first_offset;

  // APB held through reset, or set up after it
  apb_edge = (offset + 4 > 5) ? offset + 4 : 5;
  tb_check(env.apb[d].first_done && env.apb[d].first_ops.size() == 0, $sformatf(
           "die %0d: %0d APB accesses after reset did not run", d, env.apb[d].first_ops.size()));
  tb_check(env.apb[d].first_complete == edge_r + apb_edge, $sformatf(
           "die %0d: first APB access completed at edge R+%0d, expected R+%0d",
           d,
           env.apb[d].first_complete - edge_r,
           apb_edge
           ));

  // AXI subordinate, SLVERR while down
  check_first_cycle_access(d);
  foreach (env.master[d].first_cycle[i]) begin
    tb_check(env.master[d].first_cycle[i].accept_cycle >= edge_r + 3, $sformatf(
             "die %0d: %s taken at edge R+%0d",
             d,
             env.master[d].first_cycle[i].describe(),
             env.master[d].first_cycle[i].accept_cycle - edge_r
             ));
  end
  $display(
      "RESULT first_access die %0d offset %0d: APB done at R+%0d, AXI taken at R+%0d", d, offset,
      env.apb[d].first_complete - edge_r,
      env.master[d].first_cycle.size() > 0 ? env.master[d].first_cycle[0].accept_cycle - edge_r : -1);
  env.master[d].first_cycle.delete();

  // Stream beat held until link-up
  tb_check(env.stream[d].first_frame == null && env.stream[d].first_taken >= edge_r + 3, $sformatf(
           "die %0d: first stream beat %s",
           d,
           env.stream[d].first_taken < 0 ? "never taken" : $sformatf(
               "taken at edge R+%0d", env.stream[d].first_taken - edge_r
           )
           ));

  // The message without credit must not reach the partner (its model would
  // flag it), and the fabric ends up with exactly its 8 credits per class.
  // Sampled at edge R+1 it is ignored by the unit in reset, later it is
  // dropped and counted.
  tb_check(env.msg[d].first_done, $sformatf("die %0d: no message presented after reset", d));
  read_reg(d, REG_MSG_DISCARD, data);
  tb_check(data == ((offset >= 1) ? 1 : 0), $sformatf(
           "die %0d: MSG_DISCARD reads %0d after a message sampled at edge R+%0d without a credit",
           d,
           data,
           offset + 1
           ));
endtask

// Both dies reset, offsets 0 to 2
task automatic test_first_access_ctl();
  for (int pass = 0; pass < 3; pass++) begin
    if (pass > 0) begin
      wait_idle(100_000);
      env.start_reset(0, 32);
      env.start_reset(1, 32);
      while (env.st[0].rst_pre || env.st[1].rst_pre) @(posedge clk);
      for (int d = 0; d < 2; d++) arm_first_access(d, pass);
    end
    wait_link_up();
    env.watch_stall = 1'b1;
    for (int d = 0; d < 2; d++) for (int c = 0; c < 4; c++) repeat (12) env.msg[d].push(2'(c));
    fork
      check_egress_credits(0);
      check_egress_credits(1);
    join
    for (int d = 0; d < 2; d++) check_first_access(d);
    traffic(cfg.axi_count / 4, cfg.msg_count / 4, cfg.frame_count / 4);
  end
endtask

// One die reset twice under traffic
task automatic test_first_access_mid(input int die);
  int          partner;
  logic [31:0] data;
  partner = 1 - die;
  wait_link_up();
  env.watch_stall = 1'b1;
  loss_start();
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      for (int pass = 0; pass < 2; pass++) begin
        wait_cycles(3_000);
        env.start_reset(die, 32);
        while (env.st[die].rst_pre) @(posedge clk);
        arm_first_access(die, pass);
        wait_link_up();
        check_egress_credits(die);
        check_first_access(die);
        read_reg(partner, REG_LINK_DOWN, data);
        tb_check(data >= 1, $sformatf(
                 "die %0d: LINK_DOWN reads %0d after the partner's reset", partner, data));
      end
      wait_cycles(4_000);
      gen_stop = 1'b1;
    end
  join
endtask

// ----------------------------------------------------------------------------
// Remote register access with a noisy sideband
// ----------------------------------------------------------------------------
// A link-down without a reset: the flit monitor forgets its state once both
// dies have been down and up again
function automatic void expect_link_clear();
  relink_clear[0] = 1'b1;
  relink_clear[1] = 1'b1;
endfunction

logic [31:0] remote_wrr[2];
logic [31:0] remote_irq_enable[2];
int unsigned remote_done[2];

function automatic logic [31:0] strobe_merge(input logic [31:0] old, input logic [31:0] value,
                                             input logic [3:0] strb);
  logic [31:0] merged;
  for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? value[8*b+:8] : old[8*b+:8];
  return merged;
endfunction

// Unmapped words of the register map: 0x01D8, 0x01DC, 0x026C, 0x0290 to
// 0x02FC, 0x03D8 to 0x03FC and 0x0448 on
function automatic logic [15:0] unmapped_addr();
  unique case ($urandom_range(
      5
  ))
    0: return 16'h01D8 + 16'(4 * $urandom_range(1));
    1: return 16'h026C;
    2: return 16'h0290 + 16'(4 * $urandom_range(27));
    3: return 16'h03D8 + 16'(4 * $urandom_range(9));
    default: return 16'h0448 + 16'(4 * $urandom_range(100));
  endcase
endfunction

// Partner registers through the window
task automatic remote_accesses(input int d, input int unsigned count);
  int          kind;
  logic [31:0] value;
  logic [31:0] data;
  logic [ 3:0] strb;
  logic [15:0] addr;
  bit          error;
  int          p;
  p = 1 - d;
  for (int unsigned i = 0; i < count; i++) begin
    kind = $urandom_range(6);
    case (kind)
      0: begin
        env.apb[d].read(REMOTE_WINDOW | REG_ID, data, error);
        tb_check(!error && data == ID_VALUE, $sformatf(
                 "die %0d: partner ID reads %h, error %b", d, data, error));
      end
      1: begin
        for (int n = 0; n < 3; n++) value[4*n+:4] = 4'($urandom_range(15, 1));
        value[31:12] = $urandom();
        strb = 4'($urandom());
        env.apb[d].transfer(1'b1, REMOTE_WINDOW | REG_WRR_WEIGHT, value, strb, data, error);
        tb_check(!error, $sformatf("die %0d: partner WRR_WEIGHT write refused", d));
        remote_wrr[p] = strobe_merge(remote_wrr[p], value, strb) & 32'h0000_0FFF;
      end
      2: begin
        env.apb[d].read(REMOTE_WINDOW | REG_WRR_WEIGHT, data, error);
        tb_check(!error && data == remote_wrr[p], $sformatf(
                 "die %0d: partner WRR_WEIGHT reads %h, expected %h, error %b",
                 d,
                 data,
                 remote_wrr[p],
                 error
                 ));
      end
      3: begin
        env.apb[d].read(REMOTE_WINDOW | REG_LINK_STATUS, data, error);
        tb_check(!error && data[3:0] == 4'(LT_ACTIVE) && data[4], $sformatf(
                 "die %0d: partner LINK_STATUS reads %h under traffic, error %b", d, data, error));
      end
      4: begin
        addr = unmapped_addr();
        env.apb[d].read(REMOTE_WINDOW | addr, data, error);
        tb_check(error && data == '0, $sformatf(
                 "die %0d: partner read of unmapped %h gave error %b data %h", d, addr, error, data
                 ));
      end
      5: begin
        env.apb[d].write(REMOTE_WINDOW | REG_VERSION, $urandom(), error);
        tb_check(error, $sformatf("die %0d: partner VERSION write was not refused", d));
      end
      default: begin
        value = $urandom();
        env.apb[d].write(REMOTE_WINDOW | REG_IRQ_ENABLE, value, error);
        tb_check(!error, $sformatf("die %0d: partner IRQ_ENABLE write refused", d));
        remote_irq_enable[p] = value & IRQ_ALL;
        env.apb[d].read(REMOTE_WINDOW | REG_IRQ_ENABLE, data, error);
        tb_check(!error && data == remote_irq_enable[p], $sformatf(
                 "die %0d: partner IRQ_ENABLE reads %h, expected %h, error %b",
                 d,
                 data,
                 remote_irq_enable[p],
                 error
                 ));
      end
    endcase
    remote_done[d]++;
  end
endtask

task automatic read_counters(input int d, output logic [31:0] crc_err, output logic [31:0] retry,
                             output logic [31:0] give_up);
  read_reg(d, REG_SB_CRC_ERR, crc_err);
  read_reg(d, REG_SB_RETRY, retry);
  read_reg(d, REG_SB_GIVE_UP, give_up);
endtask

task automatic test_sb_remote();
  logic        [31:0] crc_err  [2];
  logic        [31:0] retry    [2];
  logic        [31:0] give_up  [2];
  logic        [31:0] data;
  bit                 error;
  int unsigned        corrupted[2];
  int unsigned        count;
  count = 40;
  remote_wrr = '{default: 32'h0000_0111};
  wait_link_up();
  env.watch_stall = 1'b1;

  // Counters clear on read
  for (int d = 0; d < 2; d++) read_counters(d, crc_err[d], retry[d], give_up[d]);
  for (int d = 0; d < 2; d++) corrupted[d] = u_channel.sb_corrupted[d];

  // Flips and lost clock pulses
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      for (int d = 0; d < 2; d++) u_channel.set_sb_error(d, 0.0015, 0.0005);
      fork
        remote_accesses(0, count);
        remote_accesses(1, count);
      join
      for (int d = 0; d < 2; d++) u_channel.set_sb_error(d, 0.0, 0.0);
      for (int d = 0; d < 2; d++) begin
        env.apb[d].write(REMOTE_WINDOW | REG_IRQ_ENABLE, 32'h0, error);
        tb_check(!error, $sformatf("die %0d: partner IRQ_ENABLE write refused", d));
      end
      gen_stop = 1'b1;
    end
  join
  wait_idle(100_000);

  // Counters against the channel
  for (int d = 0; d < 2; d++) begin
    corrupted[d] = u_channel.sb_corrupted[d] - corrupted[d];
    read_counters(d, crc_err[d], retry[d], give_up[d]);
  end
  for (int d = 0; d < 2; d++) begin
    $display(
        "RESULT sb_remote die %0d: %0d accesses, SB_CRC_ERR %0d, SB_RETRY %0d, frames corrupted towards it %0d",
        d, remote_done[d], crc_err[d], retry[d], corrupted[1-d]);
    tb_check(crc_err[d] == corrupted[1-d], $sformatf(
             "die %0d: SB_CRC_ERR reads %0d, the channel corrupted %0d frames towards it",
             d,
             crc_err[d],
             corrupted[1-d]
             ));
    tb_check(give_up[d] == 0, $sformatf("die %0d: SB_GIVE_UP reads %0d", d, give_up[d]));
  end
  tb_check(corrupted[0] > 0 && corrupted[1] > 0, "the channel corrupted no sideband frame");
  tb_check(retry[0] + retry[1] == corrupted[0] + corrupted[1], $sformatf(
           "SB_RETRY reads %0d and %0d, the channel corrupted %0d frames",
           retry[0],
           retry[1],
           corrupted[0] + corrupted[1]
           ));

  // Nine lost frames in a row exhaust the eight resends. The give-up is a
  // link-down event, so the traffic is quiet by now.
  expect_link_clear();
  u_channel.corrupt_sideband(0, 9);
  env.apb[0].read(REMOTE_WINDOW | REG_ID, data, error);
  tb_check(error && data == '0, $sformatf(
           "partner read after the retries ran out gave error %b data %h", error, data));
  read_counters(0, crc_err[0], retry[0], give_up[0]);
  read_counters(1, crc_err[1], retry[1], give_up[1]);
  tb_check(retry[0] == 8 && give_up[0] == 1 && crc_err[1] == 9, $sformatf(
           "give-up: die 0 SB_RETRY %0d SB_GIVE_UP %0d, die 1 SB_CRC_ERR %0d, expected 8, 1 and 9",
           retry[0],
           give_up[0],
           crc_err[1]
           ));
  wait_link_up();
  for (int d = 0; d < 2; d++) begin
    read_reg(d, REG_LINK_DOWN, data);
    tb_check(data >= 1, $sformatf("die %0d: LINK_DOWN reads %0d after the give-up", d, data));
  end
  for (int d = 0; d < 2; d++) remote_accesses(d, 4);
  traffic(cfg.axi_count / 4, cfg.msg_count / 4, cfg.frame_count / 4);
endtask

// ----------------------------------------------------------------------------
// Interrupts
// ----------------------------------------------------------------------------
bit            irq_watch;
logic   [31:0] irq_enable_shadow [2];
longint        irq_enable_changed[2];

// o_irq low with nothing enabled
always @(posedge clk) begin
  if (irq_watch) begin
    for (int d = 0; d < 2; d++) begin
      if (irq_enable_shadow[d] == 0 && g_cycle - irq_enable_changed[d] >= 2) begin
        tb_check(env.die_vif[d].irq === 1'b0, $sformatf(
                 "die %0d: o_irq high with IRQ_ENABLE zero", d));
      end
    end
  end
end

// A write to IRQ_ENABLE or IRQ_STATUS takes effect at the end of the second
// cycle of its access phase, and o_irq follows one cycle later. The completion
// edge still shows the old level and the next edge the new one.
task automatic irq_write(input int d, input logic [15:0] addr, input logic [31:0] value,
                         input bit irq_before, input bit irq_after, input string what);
  bit error;
  env.apb[d].write(addr, value, error);
  tb_check(!error, $sformatf("die %0d: write of %h refused", d, addr));
  if (addr == REG_IRQ_ENABLE) begin
    irq_enable_shadow[d]  = value & IRQ_ALL;
    irq_enable_changed[d] = g_cycle;
  end
  tb_check(env.die_vif[d].irq === irq_before, $sformatf(
           "die %0d: o_irq %b at the completion of %s, expected %b",
           d,
           env.die_vif[d].irq,
           what,
           irq_before
           ));
  @(posedge clk);
  tb_check(
      env.die_vif[d].irq === irq_after, $sformatf(
      "die %0d: o_irq %b one cycle after %s, expected %b", d, env.die_vif[d].irq, what, irq_after));
endtask

// Enable, disable and clear of one set source
task automatic check_irq_source(input int d, input int b);
  logic  [31:0] data;
  string        name;
  name = $sformatf("bit %0d", b);
  read_reg(d, REG_IRQ_STATUS, data);
  tb_check(data[b], $sformatf("die %0d: IRQ_STATUS reads %h, %s not set by its cause", d, data, name
           ));
  if (!data[b]) return;
  irq_write(d, REG_IRQ_ENABLE, IRQ_ALL & ~(32'h1 << b) & ~data, 1'b0, 1'b0, $sformatf(
            "enabling the clear sources other than %s", name));
  irq_write(d, REG_IRQ_ENABLE, 32'h1 << b, 1'b0, 1'b1, $sformatf("enabling %s", name));
  irq_write(d, REG_IRQ_STATUS, 32'h0, 1'b1, 1'b1, "a status write of zero");
  irq_write(d, REG_IRQ_ENABLE, 32'h0, 1'b1, 1'b0, $sformatf("disabling %s", name));
  irq_write(d, REG_IRQ_ENABLE, 32'h1 << b, 1'b0, 1'b1, $sformatf("enabling %s again", name));
  irq_write(d, REG_IRQ_STATUS, 32'h1 << b, 1'b1, 1'b0, $sformatf("clearing %s", name));
  read_reg(d, REG_IRQ_STATUS, data);
  tb_check(!data[b], $sformatf("die %0d: IRQ_STATUS reads %h after %s was cleared", d, data, name));
  irq_write(d, REG_IRQ_ENABLE, 32'h0, 1'b0, 1'b0, $sformatf("disabling %s", name));
endtask

task automatic check_retrain_cause(input int d, input retrain_cause_t expected, input string when);
  logic [31:0] data;
  retrain_cause_t seen;
  read_reg(d, REG_LINK_STATUS, data);
  seen = retrain_cause(data);
  tb_check(seen == expected, $sformatf(
           "die %0d: RETRAIN_CAUSE reads %0d (%s) %s, expected %0d (%s)",
           d,
           seen,
           seen.name(),
           when,
           expected,
           expected.name()
           ));
endtask

task automatic poll_irq_status(input int d, input int b, input longint limit, output bit seen);
  logic   [31:0] data;
  longint        start;
  start = g_cycle;
  seen  = 1'b0;
  while (!seen && g_cycle - start < limit) begin
    read_reg(d, REG_IRQ_STATUS, data);
    seen = data[b];
  end
  tb_check(seen, $sformatf("die %0d: IRQ_STATUS bit %0d not set within %0d cycles", d, b, limit));
endtask

task automatic clear_irq_status(input int d);
  bit error;
  env.apb[d].write(REG_IRQ_STATUS, IRQ_ALL, error);
  tb_check(!error, "IRQ_STATUS write refused");
endtask

localparam int IRQ_SPARE_LANE = 5;

task automatic test_irq();
  logic            [31:0] data;
  bit                     error;
  bit                     seen;
  longint unsigned        crc_seen;
  longint unsigned        replays;
  int                     dead     [4];
  dead = '{0, 1, 9, 10};
  irq_enable_shadow = '{default: 0};
  wait_link_up();
  env.watch_stall = 1'b1;
  irq_watch = 1'b1;

  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      // First link-up
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_IRQ_STATUS, data);
        tb_check(data == 32'h1 << IRQ_LINK_UP, $sformatf(
                 "die %0d: IRQ_STATUS reads %h after the first link-up", d, data));
        check_irq_source(d, IRQ_LINK_UP);
      end

      // CRC error and replay
      wait_cycles(2_000);
      crc_seen = u_channel.mon_corrupted[0];
      replays  = u_channel.mon_replays[0];
      u_channel.set_flit_error_rate(0, 0.01);
      while (u_channel.mon_corrupted[0] == crc_seen) @(posedge clk);
      u_channel.set_flit_error_rate(0, 0.0);
      poll_irq_status(1, IRQ_CRC_ERR, 2_000, seen);
      wait_cycles(2_000);
      tb_check(u_channel.mon_replays[0] > replays, "no replay after the CRC error");
      read_reg(1, REG_IRQ_STATUS, data);
      tb_check(data == 32'h1 << IRQ_CRC_ERR, $sformatf(
               "die 1: IRQ_STATUS reads %h after a CRC error and its replay", data));
      read_reg(0, REG_IRQ_STATUS, data);
      tb_check(data == 32'h1 << IRQ_REPLAY, $sformatf(
               "die 0: IRQ_STATUS reads %h after its replay", data));
      read_reg(0, REG_REPLAY, data);
      tb_check(data >= 1, $sformatf("die 0: REPLAY reads %0d after a replay on the wire", data));
      check_irq_source(1, IRQ_CRC_ERR);
      check_irq_source(0, IRQ_REPLAY);

      // Four lanes of direction A to B fail, which leaves no lane map. The
      // retrain fails, and the lanes recover before the retrain limit.
      for (int d = 0; d < 2; d++) begin
        env.apb[d].write(REG_CTRL, (sel_ctrl(d) & ~32'h0000_00F0) | 32'h0000_0070, error);
        tb_check(!error, "CTRL write refused");
      end
      foreach (dead[i]) u_channel.set_lane_dead(0, dead[i]);
      tb_note("lanes 0, 1, 9 and 10 of direction A to B dead");
      poll_irq_status(1, IRQ_TRAIN_FAIL, 200_000, seen);
      foreach (dead[i]) u_channel.set_lane_mode(0, dead[i], 0);
      tb_note("lanes of direction A to B recovered");
      wait_link_up();
      wait_cycles(500);
      check_retrain_cause(1, CAUSE_CRC_BURST, "after its lanes failed");
      check_retrain_cause(0, CAUSE_PARTNER, "after the partner's lanes failed");
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_IRQ_STATUS, data);
        $display("RESULT irq die %0d status %h after the failed retrain", d, data);
        tb_check(!data[IRQ_LINK_DOWN] && !data[IRQ_SB_GIVE_UP], $sformatf(
                 "die %0d: IRQ_STATUS reads %h after a retrain that kept the link", d, data));
        check_irq_source(d, IRQ_RETRAIN);
        check_irq_source(d, IRQ_TRAIN_FAIL);
        check_irq_source(d, IRQ_LINK_UP);
        clear_irq_status(d);
        env.apb[d].write(REG_CTRL, CTRL_RESET, error);
        tb_check(!error, "CTRL write refused");
      end

      // One lane of direction B to A fails and is repaired by a spare
      wait_cycles(2_000);
      u_channel.set_lane_dead(1, IRQ_SPARE_LANE);
      tb_note($sformatf("lane %0d of direction B to A dead", IRQ_SPARE_LANE));
      poll_irq_status(0, IRQ_LANE_FAIL, 200_000, seen);
      wait_link_up();
      wait_cycles(500);
      check_retrain_cause(0, CAUSE_CRC_BURST, "after a lane failed");
      check_retrain_cause(1, CAUSE_PARTNER, "after the partner lost a lane");
      for (int d = 0; d < 2; d++) begin
        read_reg(d, REG_IRQ_STATUS, data);
        $display("RESULT irq die %0d status %h after the lane repair", d, data);
        tb_check(
            data[IRQ_LANE_FAIL] && data[IRQ_RETRAIN] && !data[IRQ_LINK_DOWN] &&
                 !data[IRQ_TRAIN_FAIL],
            $sformatf("die %0d: IRQ_STATUS reads %h after a lane repair", d, data));
        check_irq_source(d, IRQ_LANE_FAIL);
        clear_irq_status(d);
      end
      u_channel.set_lane_mode(1, IRQ_SPARE_LANE, 0);
      gen_stop = 1'b1;
    end
  join
  wait_idle(100_000);

  // A register request given up after its resends takes the link down on
  // both dies, so the traffic is quiet first.
  for (int d = 0; d < 2; d++) clear_irq_status(d);
  expect_link_clear();
  u_channel.corrupt_sideband(0, 9);
  env.apb[0].read(REMOTE_WINDOW | REG_ID, data, error);
  tb_check(error, "partner read completed although every frame was lost");
  poll_irq_status(1, IRQ_LINK_DOWN, 20_000, seen);
  read_reg(0, REG_IRQ_STATUS, data);
  tb_check(data == (32'h1 << IRQ_SB_GIVE_UP | 32'h1 << IRQ_LINK_DOWN), $sformatf(
           "die 0: IRQ_STATUS reads %h after the sideband gave up", data));
  // Die 1 may also count CRC errors and start a retrain once die 0 stops
  // sending flits, before the fresh hello arrives.
  read_reg(1, REG_IRQ_STATUS, data);
  tb_check(data[IRQ_LINK_DOWN] && !data[IRQ_SB_GIVE_UP], $sformatf(
           "die 1: IRQ_STATUS reads %h after the partner's link-down", data));
  check_irq_source(0, IRQ_SB_GIVE_UP);
  check_irq_source(0, IRQ_LINK_DOWN);
  check_irq_source(1, IRQ_LINK_DOWN);
  wait_link_up();
  for (int d = 0; d < 2; d++) check_irq_source(d, IRQ_LINK_UP);
  gen_stop = 1'b0;
  traffic(cfg.axi_count / 4, cfg.msg_count / 4, cfg.frame_count / 4);
  irq_watch = 1'b0;
endtask

// ----------------------------------------------------------------------------
// Resets during replay and retrain
// ----------------------------------------------------------------------------
task automatic check_recovery(input int reset_die);
  logic [31:0] data;
  longint unsigned bytes[2];
  wait_link_up();
  read_reg(1 - reset_die, REG_LINK_DOWN, data);
  tb_check(data >= 1, $sformatf(
           "die %0d: LINK_DOWN reads %0d after the partner's reset", 1 - reset_die, data));
  for (int d = 0; d < 2; d++) bytes[d] = user_bytes(d);
  wait_cycles(5_000);
  for (int d = 0; d < 2; d++) begin
    tb_check(user_bytes(d) > bytes[d], $sformatf(
             "dir %0d: nothing delivered in 5,000 cycles after the link came back", d));
  end
endtask

// Reset of die 1 while die 0 replays
task automatic test_reset_replay();
  longint unsigned replays;
  longint          start;
  int              left;
  flit_hdr_t       hdr;
  wait_link_up();
  env.watch_stall = 1'b1;
  loss_start();
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(3_000);
      replays = u_channel.mon_replays[0];
      start   = g_cycle;
      u_channel.set_flit_error_rate(0, 0.02);
      while (u_channel.mon_replays[0] == replays && g_cycle - start < 20_000) @(posedge clk);
      u_channel.set_flit_error_rate(0, 0.0);
      hdr  = flit_hdr_t'(u_channel.mon_last_flit[0][8*240+:32]);
      left = u_channel.seq_diff(u_channel.mon[0].next_new - 1, int'(hdr.seq));
      tb_check(u_channel.mon_replays[0] > replays, "no replay started under flit errors");
      $display("RESULT reset_replay: die 1 reset with %0d flits of the replay still to send", left);
      tb_check(left > 0, "the replay had sent its last flit when the reset started");
      env.start_reset(1, 32);
      while (env.st[1].rst_pre) @(posedge clk);
      while (!env.st[1].rst_pre) @(posedge clk);
      check_recovery(1);
      gen_stop = 1'b1;
    end
  join
endtask

// Reset during a software retrain
task automatic test_reset_retrain(input int die);
  logic   [31:0] data;
  bit            error;
  bit            reached;
  longint        start;
  wait_link_up();
  env.watch_stall = 1'b1;
  loss_start();
  fork
    traffic(1_000_000, 1_000_000, 1_000_000);
    begin
      wait_cycles(3_000);
      env.apb[0].write(REG_CTRL, CTRL_RESET | CTRL_SW_RETRAIN, error);
      tb_check(!error, "CTRL write refused");
      start = g_cycle;
      wait_state(1 - die, 1'b0, 5_000, reached, data);
      tb_check(reached && data[3:0] != 4'(LT_ACTIVE), "no retrain after the software request");
      wait_cycles(4_000);
      read_reg(1 - die, REG_LINK_STATUS, data);
      $display("RESULT reset_retrain: die %0d reset %0d cycles into the retrain, partner state %0d",
               die, g_cycle - start, data[3:0]);
      tb_check(data[3:0] != 4'(LT_ACTIVE) && data[4], $sformatf(
               "die %0d: LINK_STATUS reads %h, the retrain is over before the reset", 1 - die, data
               ));
      check_retrain_cause(0, CAUSE_SOFTWARE, "in its software retrain");
      check_retrain_cause(1, CAUSE_PARTNER, "in the partner's software retrain");
      env.start_reset(die, 32);
      while (env.st[die].rst_pre) @(posedge clk);
      while (!env.st[die].rst_pre) @(posedge clk);
      check_recovery(die);

      // A reset clears the cause, and the partner's link-down keeps its own
      check_retrain_cause(die, CAUSE_NONE, "after its reset");
      check_retrain_cause(1 - die, (die == 0) ? CAUSE_PARTNER : CAUSE_SOFTWARE,
                          "after the partner's reset");
      gen_stop = 1'b1;
    end
  join
endtask
