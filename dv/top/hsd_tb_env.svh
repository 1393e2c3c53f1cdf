// ============================================================================
// hsd_tb_env.svh : both dies, their agents and the link events
// ============================================================================

// ----------------------------------------------------------------------------
// Slot use from the flits on the wire
// ----------------------------------------------------------------------------
class hsd_tb_slot_counter;
  int                    dir;
  bit                    counting;
  bit                    seq_known;
  logic            [7:0] next_seq;
  int unsigned           remaining    [3];
  longint unsigned       used_slots;
  longint unsigned       pad_slots;
  longint unsigned       empty_slots;
  longint unsigned       data_flits;
  longint unsigned       null_flits;
  longint unsigned       resent_flits;

  function new(int dir);
    this.dir = dir;
  endfunction

  function void clear();
    used_slots = 0;
    pad_slots = 0;
    empty_slots = 0;
    data_flits = 0;
    null_flits = 0;
    resent_flits = 0;
  endfunction

  // Walks each protocol's slot stream: a header slot gives the data slots that
  // follow it, and a header of type 0 is padding.
  function void flit(input bit [2047:0] bits);
    hsd_pkg::flit_hdr_t         hdr;
    int unsigned                proto;
    int unsigned                nslots;
    logic               [127:0] slot;
    hdr = hsd_pkg::flit_hdr_t'(bits[8*240+:32]);
    if (!hdr.is_data) begin
      if (counting) begin
        null_flits++;
        empty_slots += 15;
      end
      return;
    end
    if (seq_known && hdr.seq != next_seq) begin
      if (counting) resent_flits++;
      return;
    end
    seq_known = 1'b1;
    next_seq  = hdr.seq + 8'd1;
    if (counting) data_flits++;
    for (int c = 0; c < 4; c++) begin
      nslots = (c == 3) ? 3 : 4;
      if (hdr.tags[c] == hsd_pkg::TAG_NONE) begin
        if (counting) empty_slots += nslots;
        continue;
      end
      proto = int'(hdr.tags[c]) - 1;
      for (int s = 0; s < int'(nslots); s++) begin
        slot = bits[128*(4*c+s)+:128];
        if (remaining[proto] > 0) begin
          remaining[proto]--;
          if (counting) used_slots++;
        end else if (slot[3:0] == 4'd0) begin
          if (counting) pad_slots++;
        end else begin
          remaining[proto] = int'(slot[10:4]);
          if (counting) used_slots++;
        end
      end
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------
class hsd_tb_env;
  hsd_tb_cfg            cfg;
  virtual hsd_tb_die_if die_vif               [2];
  hsd_tb_die_state      st                    [2];
  hsd_tb_axi_model      axi_model             [2];
  hsd_tb_msg_model      msg_model             [2];
  hsd_tb_st_model       st_model              [2];
  hsd_tb_axi_master     master                [2];
  hsd_tb_axi_slave      slave                 [2];
  hsd_tb_msg_agent      msg                   [2];
  hsd_tb_st_agent       stream                [2];
  hsd_tb_apb_agent      apb                   [2];
  hsd_tb_slot_counter   slots                 [2];

  int unsigned          reset_left            [2];
  longint               reset_end             [2];
  longint               first_up              [2];
  int unsigned          partner_falls_at_reset[2];
  longint               last_deliveries;
  longint               last_progress;
  bit                   watch_stall;

  function new(
      hsd_tb_cfg cfg, virtual hsd_tb_die_if die_a, virtual hsd_tb_die_if die_b,
      virtual hsd_tb_axi_if #(8, 64, 1'b1) sub_a, virtual hsd_tb_axi_if #(8, 64, 1'b1) sub_b,
      virtual hsd_tb_axi_if #(8, 64, 1'b0) mgr_a, virtual hsd_tb_axi_if #(8, 64, 1'b0) mgr_b,
      virtual hsd_tb_msg_if msg_a, virtual hsd_tb_msg_if msg_b, virtual hsd_tb_st_if st_a,
      virtual hsd_tb_st_if st_b, virtual hsd_tb_apb_if apb_a, virtual hsd_tb_apb_if apb_b);
    this.cfg   = cfg;
    die_vif[0] = die_a;
    die_vif[1] = die_b;
    for (int d = 0; d < 2; d++) begin
      st[d] = new(d);
      axi_model[d] = new(d);
      msg_model[d] = new(d);
      st_model[d] = new(d);
      slots[d] = new(d);
      first_up[d] = -1;
    end

    // Die d's requests and data travel in direction d
    master[0] = new(0, sub_a, cfg, st[0], axi_model[0]);
    master[1] = new(1, sub_b, cfg, st[1], axi_model[1]);
    slave[0]  = new(0, mgr_a, cfg, st[0], axi_model[1]);
    slave[1]  = new(1, mgr_b, cfg, st[1], axi_model[0]);
    msg[0]    = new(0, msg_a, cfg, st[0], msg_model[0], msg_model[1]);
    msg[1]    = new(1, msg_b, cfg, st[1], msg_model[1], msg_model[0]);
    stream[0] = new(0, st_a, cfg, st[0], st_model[0], st_model[1]);
    stream[1] = new(1, st_b, cfg, st[1], st_model[1], st_model[0]);
    apb[0]    = new(0, apb_a);
    apb[1]    = new(1, apb_b);
  endfunction

  // --------------------------------------------------------------------------
  // Resets and link events
  // --------------------------------------------------------------------------
  function void start_reset(int d, int unsigned cycles);
    reset_left[d] = cycles;
  endfunction

  function void on_reset(int d);
    int p = 1 - d;
    tb_note($sformatf("die %0d enters reset", d));
    st[d].resets++;
    st[d].ever_up = 1'b0;
    st[d].down_window = 1'b1;
    st[p].down_window = 1'b1;
    partner_falls_at_reset[d] = st[p].link_falls + (st[p].link_up ? 1 : 0);
    master[p].cut_outstanding();
    axi_model[d].mark_optional(1'b1);
    axi_model[p].flush(1'b0);
    msg_model[d].mark_optional(1'b1);
    msg_model[p].mark_optional(1'b0);
    st_model[d].mark_optional(1'b1);
    st_model[p].mark_optional(1'b0);
    st_model[p].receiver_reset();
  endfunction

  function void on_link_fall(int d);
    int p = 1 - d;
    tb_note($sformatf("die %0d link down", d));
    st[d].link_falls++;
    slave[d].claim_waiting();
    axi_model[p].flush_dead();
  endfunction

  function void on_link_rise(int d);
    int p = 1 - d;
    tb_note($sformatf("die %0d link up", d));
    if (!st[d].ever_up) begin
      first_up[d] = g_cycle;
      if (!tb_passed(g_cycle - reset_end[d] <= longint'(cfg.train_limit)))
        tb_report(
            $sformatf(
            "die %0d trained in %0d cycles, limit %0d", d, g_cycle - reset_end[d], cfg.train_limit
            ));
    end
    st[d].ever_up = 1'b1;
    st[d].down_window = 1'b0;
    axi_model[p].flush(1'b1);
    msg_model[p].flush_dead();
    st_model[p].flush_dead(stream[d].rx_held, stream[d].rx_held_beat);
  endfunction

  function string reset_edge_name(int d);
    if (!st[d].rst_pre) return $sformatf("F+%0d", st[d].reset_edges);
    return $sformatf("R+%0d", st[d].run_edges);
  endfunction

  // --------------------------------------------------------------------------
  // One clock edge
  // --------------------------------------------------------------------------
  function void step();
    bit rst_next;
    bit link;

    g_cycle++;
    for (int d = 0; d < 2; d++) begin
      st[d].rst_pre = (die_vif[d].rst_n === 1'b1);
      rst_next = (reset_left[d] == 0);
      if (reset_left[d] > 0) reset_left[d]--;
      st[d].rst_next = rst_next;
      st[d].rst_last = !rst_next && reset_left[d] == 0;
      die_vif[d].rst_n_nxt = rst_next;
      die_vif[d].cycle_nxt = g_cycle;
      die_vif[d].drive_count++;
      if (!st[d].rst_pre && rst_next) begin
        reset_end[d] = g_cycle;
        apb[d].release_edge = g_cycle + 1;
      end

      // The die counts as down from edge F, although o_link_up can stay high
      // up to edge F+2 and before the first reset holds whatever its flop
      // started with.
      link = (die_vif[d].link_up === 1'b1) && st[d].rst_pre;

      if (st[d].rst_pre) begin
        if (!tb_passed(!$isunknown(die_vif[d].link_up)))
          tb_report($sformatf("die %0d: o_link_up unknown", d));
      end else if (st[d].reset_edges >= 3) begin
        if (!tb_passed(die_vif[d].link_up !== 1'b1))
          tb_report($sformatf("die %0d: o_link_up high in reset", d));
      end
      if (link != st[d].link_up) begin
        st[d].link_up = link;
        st[d].last_change = g_cycle;
        master[d].link_changed();
        if (link) on_link_rise(d);
        else on_link_fall(d);
      end
    end

    for (int d = 0; d < 2; d++) begin
      if (st[d].quiet()) begin
        if (!tb_passed(apb[d].vif.pready !== 1'b1))
          tb_report($sformatf("die %0d: PREADY high at edge %s", d, reset_edge_name(d)));
      end
      apb[d].step(st[d].may_present() && st[d].offset() == st[d].first_offset);
      master[d].step();
      slave[d].step();
      msg[d].step();
      stream[d].step();
    end

    // A reset starting at this edge affects only what follows it
    for (int d = 0; d < 2; d++) begin
      if (st[d].rst_pre && !st[d].rst_next) on_reset(d);
    end

    for (int d = 0; d < 2; d++) begin
      if (!st[d].rst_pre) begin
        st[d].reset_edges++;
        st[d].run_edges = 0;
      end else begin
        st[d].reset_edges = 0;
        if (st[d].run_edges < 1_000_000) st[d].run_edges++;
      end
    end

    // Watchdogs
    if (g_cycle >= cfg.max_cycles) begin
      report();
      $fatal(1, "watchdog: %0d cycles reached", g_cycle);
    end
    if (g_deliveries != last_deliveries || !busy()) begin
      last_deliveries = g_deliveries;
      last_progress   = g_cycle;
    end else if (watch_stall && g_cycle - last_progress > longint'(cfg.stall_limit)) begin
      report();
      $fatal(1, "watchdog: no delivery for %0d cycles with traffic pending", cfg.stall_limit);
    end
  endfunction

  task run();
    for (int d = 0; d < 2; d++) begin
      die_vif[d].rst_n_nxt = 1'b0;
      die_vif[d].drive_count++;
      apb[d].drive_idle();
    end
    forever begin
      @(posedge die_vif[0].i_clk);
      step();
    end
  endtask

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  function bit busy();
    for (int d = 0; d < 2; d++) begin
      if (!master[d].idle() || !slave[d].idle() || msg[d].queued() > 0 || stream[d].queued() > 0)
        return 1'b1;
      if (msg_model[d].pending() || st_model[d].pending() || axi_model[d].pending()) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void final_check();
    for (int d = 0; d < 2; d++) begin
      if (!tb_passed(master[d].idle()))
        tb_report($sformatf(
                  "die %0d: AXI master still has %0d outstanding and %0d queued",
                  d,
                  master[d].outstanding,
                  master[d].queued()
                  ));
      if (!tb_passed(slave[d].idle()))
        tb_report($sformatf(
                  "die %0d: memory slave has %0d addresses and %0d bursts unpaired, %0d responses pending",
                  d,
                  slave[d].aw_pend.size(),
                  slave[d].w_pend.size(),
                  slave[d].b_list.size() + slave[d].r_list.size()
                  ));
      axi_model[d].final_check();
      msg_model[d].final_check();
      st_model[d].final_check();
    end
  endfunction

  function void report();
    for (int d = 0; d < 2; d++) begin
      $display(
          "die %0d: AXI accepted %0d, done writes %0d reads %0d (SLVERR %0d, worst latency %0d), slave writes %0d reads %0d zero-strobe beats %0d",
          d, master[d].accepted_count, master[d].writes_done, master[d].reads_done,
          master[d].slverr_seen, master[d].max_latency, slave[d].writes, slave[d].reads,
          slave[d].zero_beats);
      $display("die %0d: messages sent %0d received %0d/%0d/%0d/%0d, frames sent %0d", d,
               msg[d].sent, msg[d].received_count[0], msg[d].received_count[1],
               msg[d].received_count[2], msg[d].received_count[3], stream[d].frames_sent);
      $display(
          "dir %0d: AXI delivered %0d AW %0d AR, lost %0d; messages lost %0d; frames %0d, aborts %0d, lost %0d",
          d, axi_model[d].delivered_aw, axi_model[d].delivered_ar, axi_model[d].lost,
          msg_model[d].lost, st_model[d].frames_done, st_model[d].aborts, st_model[d].lost);
    end
    // A delivery that matches its expected item is counted here and not as a
    // check, because only a mismatch can fail
    for (int d = 0; d < 2; d++) begin
      $display(
          "dir %0d: matched at delivery, not in the checks: %0d requests, %0d write beats, %0d messages",
          d, axi_model[d].delivered_aw + axi_model[d].delivered_ar, slave[1-d].beats_matched,
          msg_model[d].matched());
    end
    $display("checks %0d, failures %0d", g_checks, g_errors);
  endfunction
endclass
