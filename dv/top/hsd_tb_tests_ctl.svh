// ============================================================================
// hsd_tb_tests_ctl.svh : reset, remote register and interrupt tests
// ============================================================================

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
  env.st[d].check_run_quiet = 1'b1;
  queue_first_cycle_access(d);

  first_irq_pattern[d] = $urandom();
  env.apb[d].first_ops.delete();
  op = new(1'b1, REG_IRQ_ENABLE, first_irq_pattern[d]);
  env.apb[d].first_ops.push_back(op);
  op = new(1'b0, REG_ID, ID_VALUE);
  env.apb[d].first_ops.push_back(op);
  op = new(1'b0, REG_IRQ_ENABLE, first_irq_pattern[d] & 32'h3F);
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
             msg_waiting(d, c)
             ));
    tb_check(msg_waiting(d, c) > 0, $sformatf(
             "die %0d: class %0d had no message waiting, so its credit count was not checked",
             d,
             c
             ));
  end
  for (int c = 0; c < 4; c++) env.msg[d].blocked[c] = 1'b0;
endtask

task automatic check_first_access(input int d);
  longint edge_r;
  int     offset;
  edge_r = env.reset_end[d] + 1;
  offset = env.st[d].first_offset;

  // APB with one wait state
  tb_check(env.apb[d].first_done && env.apb[d].first_ops.size() == 0, $sformatf(
           "die %0d: %0d APB accesses after reset did not run", d, env.apb[d].first_ops.size()));
  tb_check(env.apb[d].first_complete == edge_r + offset + 3, $sformatf(
           "die %0d: first APB access completed at edge R+%0d, expected R+%0d",
           d,
           env.apb[d].first_complete - edge_r,
           offset + 3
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
  $display("RESULT first_access die %0d offset %0d: APB done at R+%0d, AXI taken at R+%0d",
           d, offset, env.apb[d].first_complete - edge_r,
           env.master[d].first_cycle.size() > 0 ? env.master[d].first_cycle[0].accept_cycle - edge_r : -1);
  env.master[d].first_cycle.delete();

  // Stream beat held until link-up
  tb_check(env.stream[d].first_frame == null && env.stream[d].first_taken >= edge_r + 3, $sformatf(
           "die %0d: first stream beat %s", d, env.stream[d].first_taken < 0 ? "never taken" :
           $sformatf("taken at edge R+%0d", env.stream[d].first_taken - edge_r)));

  // The message without credit must not reach the partner (its model would
  // flag it), and the fabric ends up with exactly its 8 credits per class.
  tb_check(env.msg[d].first_done, $sformatf("die %0d: no message presented after reset", d));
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
