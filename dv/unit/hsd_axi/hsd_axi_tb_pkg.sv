// ============================================================================
// hsd_axi_tb_pkg.sv : AXI unit testbench agents and reference model
// ============================================================================

package hsd_axi_tb_pkg;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  localparam bit [1:0] FIXED = 2'b00;
  localparam bit [1:0] INCR = 2'b01;
  localparam bit [1:0] WRAP = 2'b10;

  int unsigned errors = 0;
  bit [7:0] user_mask = '0;
  int unsigned empty_strb_pct = 0;
  int unsigned checks = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic bit chance(input int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // --------------------------------------------------------------------------
  // Reference responses, computed alike by the slave model and the checker
  // --------------------------------------------------------------------------

  function automatic bit [31:0] mix(input bit [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    return x ^ (x >> 16);
  endfunction

  function automatic bit [511:0] read_data(input bit [63:0] addr, input bit [7:0] id,
                                           input int beat, input int die);
    bit [511:0] d;
    bit [ 31:0] h;
    h = mix(addr[31:0] ^ mix(addr[63:32]) ^ {8'(die), id, 16'(beat)});
    for (int w = 0; w < 16; w++) begin
      h           = mix(h + 32'(w) + 32'h9e37_79b9);
      d[w*32+:32] = h;
    end
    return d;
  endfunction

  function automatic bit [1:0] read_resp(input bit [63:0] addr, input int beat);
    bit [31:0] h;
    h = mix(addr[31:0] ^ 32'(beat * 7919));
    return (h[5:0] == 6'd0) ? SLVERR : ((h[5:0] == 6'd1) ? DECERR : OKAY);
  endfunction

  function automatic bit [1:0] write_resp(input bit [63:0] addr, input bit [7:0] id);
    bit [31:0] h;
    h = mix(addr[31:0] ^ 32'(id) ^ 32'h55aa_0000);
    return (h[4:0] == 5'd0) ? SLVERR : OKAY;
  endfunction

  // --------------------------------------------------------------------------
  // Transaction
  // --------------------------------------------------------------------------

  class axi_txn;
    int unsigned         serial;
    int                  die;
    bit                  write;
    bit          [  7:0] id;
    bit          [ 63:0] addr;
    bit          [  7:0] len;
    bit          [  2:0] size;
    bit          [  1:0] burst;
    bit                  lock;
    bit          [  3:0] cache;
    bit          [  2:0] prot;
    bit          [  3:0] qos;
    bit          [  3:0] region;
    bit          [  7:0] user;
    bit          [511:0] data     [$];
    bit          [ 63:0] strb     [$];

    // Progress and fate
    bit                  refused;
    bit                  cut;
    bit                  s_cut;
    bit                  dropped;
    bit                  aw_done;
    int                  m_wbeats;
    int                  m_rbeats;
    int                  s_wbeats;
    int                  s_rbeats;
    bit                  executed;

    function automatic bit same_request(input axi_txn other);
      return id == other.id && addr == other.addr && len == other.len && size == other.size
             && burst == other.burst && lock == other.lock && cache == other.cache
             && prot == other.prot && qos == other.qos && region == other.region && user == other.user;
    endfunction

    function string show();
      return $sformatf(
          "%s#%0d die%0d id=%0h addr=%h len=%0d size=%0d burst=%0d",
          write ? "W" : "R",
          serial,
          die,
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  // Byte lanes of one beat as the AXI address rules give them
  function automatic bit [63:0] beat_lanes(input axi_txn t, input int beat);
    longint unsigned        nbytes;
    longint unsigned        aligned;
    longint unsigned        a;
    longint unsigned        total;
    longint unsigned        lower;
    bit              [63:0] lanes;
    nbytes  = 64'd1 << t.size;
    aligned = t.addr & ~(nbytes - 1);
    total   = nbytes * (t.len + 1);
    if (t.burst == FIXED) a = t.addr;
    else if (beat == 0) a = t.addr;
    else if (t.burst == INCR) a = aligned + nbytes * beat;
    else begin
      longint unsigned base;
      base = (t.addr / total) * total;
      a    = base + ((aligned - base + nbytes * beat) % total);
    end
    lanes = '0;
    lower = a % 64;
    for (longint unsigned b = lower; b < ((a & ~(nbytes - 1)) % 64) + nbytes; b++) lanes[b] = 1'b1;
    return lanes;
  endfunction

  // Random legal request; modes pick the burst shape
  function automatic axi_txn make_txn(input int die, input bit write, input int unsigned serial,
                                      input int id_range, input int kind);
    axi_txn        t;
    int            bytes;
    bit     [63:0] base;
    t        = new();
    t.serial = serial;
    t.die    = die;
    t.write  = write;
    t.id     = 8'($urandom_range(id_range - 1));
    t.lock   = 1'($urandom);
    t.cache  = 4'($urandom);
    t.prot   = 3'($urandom);
    t.qos    = 4'($urandom);
    t.region = 4'($urandom);
    t.user   = 8'($urandom) & user_mask;
    base     = {$urandom, $urandom} & 64'hffff_ffff_ffff_f000;
    case (kind)
      // Short and long full-width INCR bursts
      0: begin
        t.burst = INCR;
        t.size  = 3'd6;
        t.len   = chance(70) ? 8'($urandom_range(3)) : 8'($urandom_range(63));
      end
      // Full 16-beat segments, for throughput
      2: begin
        t.burst = INCR;
        t.size  = 3'd6;
        t.len   = 8'd15;
      end
      // Longest full bursts, 4 KB each
      3: begin
        t.burst = INCR;
        t.size  = 3'd4;
        t.len   = 8'd255;
      end
      // Any shape
      default: begin
        t.burst = chance(15) ? FIXED : (chance(20) ? WRAP : INCR);
        t.size  = 3'($urandom_range(6));
        if (t.burst == WRAP) t.len = 8'((2 << $urandom_range(3)) - 1);
        else if (t.burst == FIXED) t.len = 8'($urandom_range(15));
        else t.len = chance(80) ? 8'($urandom_range(20)) : 8'($urandom_range(255));
      end
    endcase
    bytes = (int'(t.len) + 1) << t.size;
    if (t.burst == INCR && bytes > 4096) t.len = 8'((4096 >> t.size) - 1);
    bytes = (int'(t.len) + 1) << t.size;
    if (t.burst == INCR) t.addr = base + 64'($urandom_range(4096 - bytes));
    else t.addr = base + 64'($urandom_range(4095));
    if (t.burst == WRAP) t.addr = t.addr & ~((64'd1 << t.size) - 1);
    if (write) fill_write(t);
    return t;
  endfunction

  function automatic void fill_write(input axi_txn t);
    t.data.delete();
    t.strb.delete();
    for (int b = 0; b <= int'(t.len); b++) begin
      bit [511:0] d;
      bit [ 63:0] s;
      for (int w = 0; w < 16; w++) d[w*32+:32] = $urandom;
      s = beat_lanes(t, b);
      if (chance(10)) s = s & {$urandom, $urandom};
      if (empty_strb_pct != 0 && chance(empty_strb_pct)) s = '0;
      t.data.push_back(d);
      t.strb.push_back(s);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Slave model on a manager port
  // --------------------------------------------------------------------------

  typedef struct {
    bit [7:0] id;
    bit [1:0] resp;
  } b_rsp_t;

  class axi_slave;
    virtual hsd_axi_tb_if vif;
    int                   die;
    int unsigned          aw_pct              = 80;
    int unsigned          w_pct               = 80;
    int unsigned          ar_pct              = 80;
    int unsigned          b_pct               = 70;
    int unsigned          r_pct               = 70;
    bit                   one_write           = 1'b0;
    bit                   interleave          = 1'b1;

    axi_txn               exp_aw         [$];
    axi_txn               exp_ar         [$];
    axi_txn               wq             [$];
    axi_txn               rd             [$];
    b_rsp_t               bq             [$];
    bit                   busy;
    int                   b_pick;
    int                   r_pick;
    axi_txn               r_cur;
    bit                   real_w_pending;
    bit                   prev_awvalid;
    bit                   prev_arvalid;
    int unsigned          writes_done;
    int unsigned          reads_done;
    int unsigned          fill_beats;
    int unsigned          held_empty;
    int unsigned          pause_r;
    int unsigned          pause_left;
    axi_txn               paused;
    bit                   b_hs;
    bit                   r_hs;
    int unsigned          aw_taken;
    int unsigned          w_bursts;

    function new(virtual hsd_axi_tb_if vif, int die);
      this.vif = vif;
      this.die = die;
    endfunction

    function void reset_drive();
      vif.awready = 1'b0;
      vif.wready  = 1'b0;
      vif.arready = 1'b0;
      vif.bvalid  = 1'b0;
      vif.bid     = '0;
      vif.bresp   = '0;
      vif.rvalid  = 1'b0;
      vif.rid     = '0;
      vif.rdata   = '0;
      vif.rresp   = '0;
      vif.rlast   = 1'b0;
    endfunction

    function bit aw_matches(axi_txn t);
      return t.id == vif.awid && t.addr == vif.awaddr && t.len == vif.awlen
             && t.size == vif.awsize && t.burst == vif.awburst && t.lock == vif.awlock
             && t.cache == vif.awcache && t.prot == vif.awprot && t.qos == vif.awqos
             && t.region == vif.awregion && vif.awuser == t.user;
    endfunction

    function bit ar_matches(axi_txn t);
      return t.id == vif.arid && t.addr == vif.araddr && t.len == vif.arlen
             && t.size == vif.arsize && t.burst == vif.arburst && t.lock == vif.arlock
             && t.cache == vif.arcache && t.prot == vif.arprot && t.qos == vif.arqos
             && t.region == vif.arregion && vif.aruser == t.user;
    endfunction

    // Handshakes of the cycle that ends at this edge
    function void sample (bit retrain_long);
      if (retrain_long && vif.awvalid && !prev_awvalid)
        fail($sformatf("die%0d manager: new AW issued during retrain", die));
      if (retrain_long && vif.arvalid && !prev_arvalid)
        fail($sformatf("die%0d manager: new AR issued during retrain", die));
      prev_awvalid = vif.awvalid;
      prev_arvalid = vif.arvalid;
      if (vif.wvalid)
        check(aw_taken + (vif.awvalid ? 1 : 0) > w_bursts, $sformatf(
              "die%0d manager: WVALID before the AWVALID of its burst", die));
      if (vif.awvalid && vif.awready) aw_taken++;
      if (vif.wvalid && vif.wready && vif.wlast) w_bursts++;

      if (vif.awvalid && vif.awready) begin
        if (exp_aw.size() == 0) begin
          fail($sformatf(
               "die%0d manager: AW id=%0h addr=%h with none expected", die, vif.awid, vif.awaddr));
        end else begin
          axi_txn t;
          t = exp_aw.pop_front();
          check(aw_matches(t), $sformatf("die%0d manager: AW differs from %s", die, t.show()));
          t.executed = 1'b1;
          wq.push_back(t);
          if (one_write) busy = 1'b1;
        end
      end

      if (vif.wvalid && vif.wready) begin
        if (wq.size() == 0) begin
          fail($sformatf("die%0d manager: W beat without an AW", die));
        end else begin
          axi_txn t;
          int     b;
          t = wq[0];
          b = t.s_wbeats;
          check(vif.wlast == (b == int'(t.len)), $sformatf(
                "die%0d manager: WLAST wrong at beat %0d of %s", die, b, t.show()));
          // The beat held on W at the link-down is a real one and may have
          // no strobes. Every later beat of a cut write is a fill beat.
          if (t.cut && !real_w_pending) begin
            check(vif.wstrb == '0, $sformatf(
                  "die%0d manager: real write data after link-down, %s", die, t.show()));
            check(vif.wdata == '0, $sformatf("die%0d manager: fill beat with data", die));
            fill_beats++;
          end else begin
            check(vif.wdata == t.data[b] && vif.wstrb == t.strb[b], $sformatf(
                  "die%0d manager: W beat %0d differs in %s", die, b, t.show()));
            if (t.cut && vif.wstrb == '0) held_empty++;
          end
          real_w_pending = 1'b0;
          t.s_wbeats++;
          if (vif.wlast) begin
            void'(wq.pop_front());
            bq.push_back('{id: t.id, resp: write_resp(t.addr, t.id)});
            busy = 1'b0;
            writes_done++;
          end
        end
      end

      b_hs = vif.bvalid && vif.bready;
      r_hs = vif.rvalid && vif.rready;
      if (b_hs) bq.delete(b_pick);

      if (vif.arvalid && vif.arready) begin
        if (exp_ar.size() == 0) begin
          fail($sformatf(
               "die%0d manager: AR id=%0h addr=%h with none expected", die, vif.arid, vif.araddr));
        end else begin
          axi_txn t;
          t = exp_ar.pop_front();
          check(ar_matches(t), $sformatf("die%0d manager: AR differs from %s", die, t.show()));
          t.executed = 1'b1;
          rd.push_back(t);
        end
      end

      if (vif.rvalid && vif.rready) begin
        axi_txn t;
        t = rd[r_pick];
        t.s_rbeats++;
        if (pause_r != 0 && t.len >= 8 && t.s_rbeats == int'(t.len) / 2) begin
          pause_left = pause_r;
          paused     = t;
        end
        if (t.s_rbeats > int'(t.len)) begin
          rd.delete(r_pick);
          reads_done++;
        end
      end
    endfunction

    // Link-down: requests not yet presented are gone for good
    function void link_down();
      axi_txn held;
      // A beat held on W by a write that an earlier link-down already cut
      // is a fill beat, unless it is still the real beat held at that cut.
      // The shared cut flag may already be set by the subordinate side of
      // this link-down, so the manager side keeps its own.
      held = (wq.size() != 0) ? wq[0] : ((exp_aw.size() != 0) ? exp_aw[0] : null);
      if (held == null || !held.s_cut) real_w_pending = vif.wvalid && !vif.wready;
      while (exp_aw.size() > (vif.awvalid && !vif.awready ? 1 : 0)) begin
        axi_txn t;
        t         = exp_aw.pop_back();
        t.dropped = 1'b1;
      end
      while (exp_ar.size() > (vif.arvalid && !vif.arready ? 1 : 0)) begin
        axi_txn t;
        t         = exp_ar.pop_back();
        t.dropped = 1'b1;
      end
      foreach (exp_aw[i]) begin
        exp_aw[i].cut   = 1'b1;
        exp_aw[i].s_cut = 1'b1;
      end
      foreach (wq[i]) begin
        wq[i].cut   = 1'b1;
        wq[i].s_cut = 1'b1;
      end
    endfunction

    // Reset of this die: everything in flight here is gone
    function void reset_all();
      foreach (exp_aw[i]) exp_aw[i].dropped = 1'b1;
      foreach (exp_ar[i]) exp_ar[i].dropped = 1'b1;
      exp_aw.delete();
      exp_ar.delete();
      wq.delete();
      rd.delete();
      bq.delete();
      busy           = 1'b0;
      pause_left     = 0;
      r_cur          = null;
      real_w_pending = 1'b0;
      prev_awvalid   = 1'b0;
      prev_arvalid   = 1'b0;
      aw_taken       = 0;
      w_bursts       = 0;
      b_hs           = 1'b0;
      r_hs           = 1'b0;
      reset_drive();
    endfunction

    function bit eligible_r(int i);
      for (int j = 0; j < i; j++) if (rd[j].id == rd[i].id) return 1'b0;
      return 1'b1;
    endfunction

    function void drive();
      // AW and W
      if (one_write) vif.awready = vif.awvalid && vif.wvalid && !busy && wq.size() == 0;
      else vif.awready = chance(aw_pct);
      if (one_write) vif.wready = busy && chance(w_pct);
      else vif.wready = (wq.size() != 0) && chance(w_pct);
      vif.arready = chance(ar_pct);

      // B, oldest of its ID first
      if (!vif.bvalid || b_hs) begin
        vif.bvalid = 1'b0;
        if (bq.size() != 0 && chance(b_pct)) begin
          int i;
          bit ok;
          i  = $urandom_range(bq.size() - 1);
          ok = 1'b1;
          for (int j = 0; j < i; j++) if (bq[j].id == bq[i].id) ok = 1'b0;
          if (!ok) i = 0;
          b_pick     = i;
          vif.bvalid = 1'b1;
          vif.bid    = bq[i].id;
          vif.bresp  = bq[i].resp;
        end
      end

      // R, oldest read of its ID first, beats of IDs interleaved
      // A pause inside a burst: the beats given so far must reach the far end
      if (pause_left != 0) begin
        pause_left--;
        if (pause_left == 0 && !paused.cut && !paused.dropped)
          check(paused.m_rbeats == paused.s_rbeats, $sformatf(
                "die%0d: %0d of %0d beats of %s arrived during a pause",
                die,
                paused.m_rbeats,
                paused.s_rbeats,
                paused.show()
                ));
      end
      if ((!vif.rvalid || r_hs) && pause_left != 0) vif.rvalid = 1'b0;
      else if (!vif.rvalid || r_hs) begin
        vif.rvalid = 1'b0;
        if (rd.size() != 0 && chance(r_pct)) begin
          int i;
          i = 0;
          if (r_cur != null) begin
            for (int j = 0; j < rd.size(); j++) if (rd[j] == r_cur) i = j;
          end
          if (interleave || r_cur == null || rd[i] != r_cur) begin
            i = $urandom_range(rd.size() - 1);
            if (!eligible_r(i)) i = 0;
          end
          r_pick     = i;
          r_cur      = rd[i];
          vif.rvalid = 1'b1;
          vif.rid    = rd[i].id;
          vif.rdata  = read_data(rd[i].addr, rd[i].id, rd[i].s_rbeats, die);
          vif.rresp  = read_resp(rd[i].addr, rd[i].s_rbeats);
          vif.rlast  = (rd[i].s_rbeats == int'(rd[i].len));
        end
      end
    endfunction

    function bit idle();
      return exp_aw.size() == 0 && exp_ar.size() == 0 && wq.size() == 0 && rd.size() == 0
             && bq.size() == 0;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Master model on a subordinate port, with its checker
  // --------------------------------------------------------------------------

  class axi_master;
    virtual hsd_axi_tb_if vif;
    int                   die;
    axi_slave             remote;
    int unsigned          aw_pct                    = 70;
    int unsigned          w_pct                     = 80;
    int unsigned          ar_pct                    = 70;
    int unsigned          b_pct                     = 80;
    int unsigned          r_pct                     = 80;
    bit                   w_before_aw               = 1'b0;
    int unsigned          max_out                   = 80;
    int                   id_range                  = 8;
    int                   kind                      = 1;
    int unsigned          wr_pct                    = 50;

    axi_txn               aw_q           [  $];
    axi_txn               w_q            [  $];
    axi_txn               ar_q           [  $];
    axi_txn               dir_q          [  $];
    axi_txn               exp_b          [256] [$];
    axi_txn               exp_r          [256] [$];
    int unsigned          serial;
    int unsigned          issued;
    int unsigned          outstanding;
    int unsigned          done_wr;
    int unsigned          done_rd;
    int unsigned          slverr_seen;
    bit                   real_r_pending;
    longint unsigned      data_beats;
    longint unsigned      first_beat;
    longint unsigned      last_beat;
    bit                   aw_hs;
    bit                   w_hs;
    bit                   ar_hs;
    bit                   eager;
    int unsigned          lost;
    int unsigned          pause_w;
    int unsigned          pause_left;
    int unsigned          pauses;

    function new(virtual hsd_axi_tb_if vif, int die);
      this.vif = vif;
      this.die = die;
    endfunction

    function void reset_drive();
      vif.awvalid  = 1'b0;
      vif.awid     = '0;
      vif.awaddr   = '0;
      vif.awlen    = '0;
      vif.awsize   = '0;
      vif.awburst  = '0;
      vif.awlock   = '0;
      vif.awcache  = '0;
      vif.awprot   = '0;
      vif.awqos    = '0;
      vif.awregion = '0;
      vif.awuser   = '0;
      vif.wvalid   = 1'b0;
      vif.wdata    = '0;
      vif.wstrb    = '0;
      vif.wlast    = 1'b0;
      vif.bready   = 1'b0;
      vif.arvalid  = 1'b0;
      vif.arid     = '0;
      vif.araddr   = '0;
      vif.arlen    = '0;
      vif.arsize   = '0;
      vif.arburst  = '0;
      vif.arlock   = '0;
      vif.arcache  = '0;
      vif.arprot   = '0;
      vif.arqos    = '0;
      vif.arregion = '0;
      vif.aruser   = '0;
      vif.rready   = 1'b0;
    endfunction

    function void add(axi_txn t);
      outstanding++;
      issued++;
      if (t.write) begin
        aw_q.push_back(t);
        w_q.push_back(t);
      end else begin
        ar_q.push_back(t);
      end
    endfunction

    // New transactions, directed ones first
    function void generate_some(int unsigned limit);
      if (issued >= limit || outstanding >= max_out) return;
      if (dir_q.size() != 0) begin
        axi_txn t;
        t        = dir_q.pop_front();
        t.serial = serial++;
        add(t);
      end else if (chance(50)) begin
        add(make_txn(die, chance(wr_pct), serial++, id_range, kind));
      end
    endfunction

    longint unsigned now;

    function void count_beat();
      if (data_beats == 0) first_beat = now;
      last_beat = now;
      data_beats++;
    endfunction

    function void sample (bit link_up, bit retrain);
      aw_hs = vif.awvalid && vif.awready;
      w_hs  = vif.wvalid && vif.wready;
      ar_hs = vif.arvalid && vif.arready;
      if (vif.awvalid && vif.awready) begin
        axi_txn t;
        if (retrain) fail($sformatf("die%0d subordinate: AW taken during retrain", die));
        t         = aw_q.pop_front();
        t.aw_done = 1'b1;
        t.refused = !link_up;
        exp_b[t.id].push_back(t);
        if (!t.refused) remote.exp_aw.push_back(t);
      end

      if (vif.wvalid && vif.wready) begin
        axi_txn t;
        if (retrain) fail($sformatf("die%0d subordinate: W taken during retrain", die));
        t = w_q[0];
        t.m_wbeats++;
        count_beat();
        if (pause_w != 0 && t.len >= 8 && t.m_wbeats == int'(t.len) / 2) pause_left = pause_w;
        if (t.m_wbeats > int'(t.len)) void'(w_q.pop_front());
      end

      if (vif.arvalid && vif.arready) begin
        axi_txn t;
        if (retrain) fail($sformatf("die%0d subordinate: AR taken during retrain", die));
        t         = ar_q.pop_front();
        t.refused = !link_up;
        exp_r[t.id].push_back(t);
        if (!t.refused) remote.exp_ar.push_back(t);
      end

      if (vif.bvalid && vif.bready) begin
        if (exp_b[vif.bid].size() == 0) begin
          fail($sformatf("die%0d subordinate: B id=%0h with none expected", die, vif.bid));
        end else begin
          axi_txn       t;
          bit     [1:0] want;
          t    = exp_b[vif.bid].pop_front();
          want = write_resp(t.addr, t.id);
          check(t.m_wbeats == int'(t.len) + 1, $sformatf(
                "die%0d subordinate: B before the last W beat of %s", die, t.show()));
          if (t.refused || t.dropped) begin
            check(vif.bresp == SLVERR, $sformatf(
                  "die%0d subordinate: %s needs SLVERR, got %0d", die, t.show(), vif.bresp));
          end else if (t.cut) begin
            check(vif.bresp == SLVERR || (t.executed && vif.bresp == want), $sformatf(
                  "die%0d subordinate: cut %s got %0d", die, t.show(), vif.bresp));
          end else begin
            check(vif.bresp == want, $sformatf(
                  "die%0d subordinate: %s resp %0d, want %0d", die, t.show(), vif.bresp, want));
          end
          if (vif.bresp == SLVERR) slverr_seen++;
          outstanding--;
          done_wr++;
        end
      end

      if (vif.rvalid && vif.rready) begin
        if (exp_r[vif.rid].size() == 0) begin
          fail($sformatf("die%0d subordinate: R id=%0h with none expected", die, vif.rid));
        end else begin
          axi_txn t;
          int     b;
          bit     last;
          t    = exp_r[vif.rid][0];
          b    = t.m_rbeats;
          last = (b == int'(t.len));
          count_beat();
          check(vif.rlast == last, $sformatf(
                "die%0d subordinate: RLAST %0d at beat %0d of %s", die, vif.rlast, b, t.show()));
          if (t.refused || (t.cut && !real_r_pending)) begin
            check(
                vif.rresp == SLVERR && vif.rdata == '0, $sformatf(
                "die%0d subordinate: %s beat %0d needs SLVERR, got %0d", die, t.show(), b, vif.rresp
                ));
          end else begin
            bit [  1:0] want_resp;
            bit [511:0] want_data;
            want_resp = read_resp(t.addr, b);
            want_data = read_data(t.addr, t.id, b, remote.die);
            check(vif.rresp == want_resp && vif.rdata == want_data, $sformatf(
                  "die%0d subordinate: R beat %0d of %s: resp %0d want %0d, data %s",
                  die,
                  b,
                  t.show(),
                  vif.rresp,
                  want_resp,
                  (vif.rdata == want_data) ? "right" : "wrong"
                  ));
          end
          real_r_pending = 1'b0;
          if (vif.rresp == SLVERR && last) slverr_seen++;
          t.m_rbeats++;
          if (last) begin
            void'(exp_r[vif.rid].pop_front());
            outstanding--;
            done_rd++;
          end
        end
      end
    endfunction

    function void link_down();
      // Only a beat of a read not cut before can still be real
      real_r_pending = vif.rvalid && !vif.rready && exp_r[vif.rid].size() != 0
                       && !exp_r[vif.rid][0].cut;
      for (int i = 0; i < 256; i++) begin
        for (int j = 0; j < exp_b[i].size(); j++) exp_b[i][j].cut = 1'b1;
        for (int j = 0; j < exp_r[i].size(); j++) exp_r[i][j].cut = 1'b1;
      end
    endfunction

    function void drive();
      if (!vif.awvalid || aw_hs) begin
        vif.awvalid = 1'b0;
        if (aw_q.size() != 0 && (eager || chance(aw_pct))) begin
          axi_txn t;
          t            = aw_q[0];
          vif.awvalid  = 1'b1;
          vif.awid     = t.id;
          vif.awaddr   = t.addr;
          vif.awlen    = t.len;
          vif.awsize   = t.size;
          vif.awburst  = t.burst;
          vif.awlock   = t.lock;
          vif.awcache  = t.cache;
          vif.awprot   = t.prot;
          vif.awqos    = t.qos;
          vif.awregion = t.region;
          vif.awuser   = t.user;
        end
      end
      // A pause inside a burst: the beats taken so far must reach the far end
      if (pause_left != 0) begin
        pause_left--;
        if (pause_left == 0 && w_q.size() != 0 && !w_q[0].refused && !w_q[0].cut) begin
          pauses++;
          check(w_q[0].s_wbeats == w_q[0].m_wbeats, $sformatf(
                "die%0d: %0d of %0d beats of %s arrived during a pause",
                die,
                w_q[0].s_wbeats,
                w_q[0].m_wbeats,
                w_q[0].show()
                ));
        end
      end
      if (!vif.wvalid || w_hs) begin
        vif.wvalid = 1'b0;
        if (w_q.size() != 0 && (w_before_aw || w_q[0].aw_done) && pause_left == 0 && chance(
                w_pct
            )) begin
          axi_txn t;
          t          = w_q[0];
          vif.wvalid = 1'b1;
          vif.wdata  = t.data[t.m_wbeats];
          vif.wstrb  = t.strb[t.m_wbeats];
          vif.wlast  = (t.m_wbeats == int'(t.len));
        end
      end
      if (!vif.arvalid || ar_hs) begin
        vif.arvalid = 1'b0;
        if (ar_q.size() != 0 && (eager || chance(ar_pct))) begin
          axi_txn t;
          t            = ar_q[0];
          vif.arvalid  = 1'b1;
          vif.arid     = t.id;
          vif.araddr   = t.addr;
          vif.arlen    = t.len;
          vif.arsize   = t.size;
          vif.arburst  = t.burst;
          vif.arlock   = t.lock;
          vif.arcache  = t.cache;
          vif.arprot   = t.prot;
          vif.arqos    = t.qos;
          vif.arregion = t.region;
          vif.aruser   = t.user;
        end
      end
      vif.bready = chance(b_pct);
      vif.rready = chance(r_pct);
      eager      = 1'b0;
    endfunction

    // Reset of this die: the fabric master restarts too, and its first
    // requests are presented in the first cycle after the reset
    function void reset_all();
      axi_txn t;
      lost += outstanding;
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      for (int i = 0; i < 256; i++) begin
        exp_b[i].delete();
        exp_r[i].delete();
      end
      outstanding    = 0;
      real_r_pending = 1'b0;
      aw_hs          = 1'b0;
      w_hs           = 1'b0;
      ar_hs          = 1'b0;
      add(make_txn(die, 1'b1, serial++, id_range, kind));
      add(make_txn(die, 1'b0, serial++, id_range, kind));
      eager = 1'b1;
      reset_drive();
    endfunction

    function bit idle();
      return outstanding == 0 && aw_q.size() == 0 && w_q.size() == 0 && ar_q.size() == 0;
    endfunction
  endclass

endpackage
