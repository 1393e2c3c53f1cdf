// ============================================================================
// hsd_tb_axi.svh : AXI transactions, model, master and memory slave
// ============================================================================

localparam logic [1:0] AXI_FIXED = 2'd0;
localparam logic [1:0] AXI_INCR = 2'd1;
localparam logic [1:0] AXI_WRAP = 2'd2;
localparam logic [1:0] AXI_OKAY = 2'd0;
localparam logic [1:0] AXI_SLVERR = 2'd2;
localparam logic [1:0] AXI_DECERR = 2'd3;

// Burst lengths (beats - 1) of a wrapping burst
localparam int unsigned AXI_WRAP_LENS[4] = '{1, 3, 7, 15};

// Address bits 47:40 select the response of the memory slave
localparam logic [7:0] REGION_SLVERR = 8'hEE;
localparam logic [7:0] REGION_DECERR = 8'hDD;

function automatic logic [1:0] region_resp(input logic [63:0] addr);
  if (addr[47:40] == REGION_SLVERR) return AXI_SLVERR;
  if (addr[47:40] == REGION_DECERR) return AXI_DECERR;
  return AXI_OKAY;
endfunction

// Read data pattern, a function of the request fields only
function automatic logic [511:0] read_pattern(input logic [7:0] id, input logic [63:0] addr,
                                              input logic [7:0] len, input logic [2:0] size,
                                              input logic [1:0] burst, input int beat);
  logic [ 63:0] seed;
  logic [511:0] value;
  seed = mix64(addr ^ {id, len, 5'(size), burst, 16'(beat), 24'h5A_17C3});
  for (int i = 0; i < 8; i++) value[64*i+:64] = mix64(seed + 64'(i));
  return value;
endfunction

// ----------------------------------------------------------------------------
// Transaction
// ----------------------------------------------------------------------------
class hsd_tb_axi_txn;
  bit                  is_write;
  bit          [  7:0] id;
  bit          [  7:0] len;
  bit          [  2:0] size;
  bit          [  1:0] burst;
  bit          [  3:0] cache;
  bit          [  2:0] prot;
  bit          [  3:0] qos;
  bit          [  3:0] region;
  bit          [  1:0] err_kind;
  bit          [  1:0] strobe_kind;
  bit                  lock;
  bit          [ 63:0] addr;
  logic        [511:0] wdata            [$];
  logic        [ 63:0] wstrb            [$];

  // Knobs of the draw
  int unsigned         id_pool               = 16;
  int unsigned         max_len               = 255;
  int unsigned         write_percent         = 50;
  int unsigned         error_percent         = 4;
  bit                  full_only             = 0;

  // Master bookkeeping
  int                  die;
  int unsigned         serial;
  bit                  w_first;
  int unsigned         aw_delay;
  int unsigned         w_delay;
  bit                  aw_presented;
  longint              aw_present_cycle;
  bit                  w_started;
  int unsigned         w_sent;
  bit                  accepted;
  longint              accept_cycle;
  bit                  first_access;
  bit                  slverr_expected;
  bit                  maybe;
  bit                  cut;
  int unsigned         r_beats;
  longint              done_cycle;

  // Model bookkeeping at the far manager
  bit                  optional;
  bit                  dead;

  // Shape picked ahead of the other fields; a want_ field of -1 leaves it random
  int                  want_write            = -1;
  int                  want_burst            = -1;
  int                  want_size             = -1;
  int                  want_len              = -1;
  int                  want_err              = -1;
  bit                  pick_write;
  bit          [  1:0] pick_burst;
  bit          [  2:0] pick_size;
  bit          [  1:0] pick_err;
  int unsigned         len_cap;

  // Fields are drawn with $urandom instead of randomize(), because Verilator
  // runs its constraint solver as a separate process at about 100 calls a
  // second. Every field is uniform over its legal values, and the draw fails
  // when none is left.
  function bit draw();
    int unsigned len_max;
    int unsigned wrap_lens[$];

    pick_shape();
    if (id_pool == 0) return 1'b0;

    // Legal lengths
    len_max = (len_cap < 255) ? len_cap : 255;
    if (pick_burst == AXI_FIXED && len_max > 15) len_max = 15;
    if (pick_burst == AXI_INCR && len_max > (4096 >> pick_size) - 1) begin
      len_max = (4096 >> pick_size) - 1;
    end
    if (pick_burst == AXI_WRAP) begin
      foreach (AXI_WRAP_LENS[i]) begin
        if (AXI_WRAP_LENS[i] <= len_max) wrap_lens.push_back(AXI_WRAP_LENS[i]);
      end
    end
    if (want_len >= 0) begin
      if (want_len > len_max) return 1'b0;
      if (pick_burst == AXI_WRAP && !(want_len inside {wrap_lens})) return 1'b0;
    end else if (pick_burst == AXI_WRAP && wrap_lens.size() == 0) begin
      return 1'b0;
    end

    is_write = pick_write;
    burst    = pick_burst;
    size     = pick_size;
    err_kind = pick_err;
    id       = 8'($urandom_range((id_pool < 256) ? id_pool - 1 : 255));
    if (want_len >= 0) len = 8'(want_len);
    else if (burst == AXI_WRAP) len = 8'(wrap_lens[$urandom_range(wrap_lens.size()-1)]);
    else len = 8'($urandom_range(len_max));
    cache       = 4'($urandom);
    prot        = 3'($urandom);
    qos         = 4'($urandom);
    region      = 4'($urandom);
    strobe_kind = 2'($urandom);
    fill();
    return 1'b1;
  endfunction

  // Weighted picks ahead of the uniform draws
  function void pick_shape();
    int unsigned roll;
    pick_write = (want_write >= 0) ? want_write[0] : chance(write_percent);
    roll = $urandom_range(99);
    if (want_burst >= 0) pick_burst = 2'(want_burst);
    else if (full_only) pick_burst = AXI_INCR;
    else pick_burst = (roll < 70) ? AXI_INCR : (roll < 85) ? AXI_FIXED : AXI_WRAP;
    if (want_size >= 0) pick_size = 3'(want_size);
    else if (full_only || chance(50)) pick_size = 3'd6;
    else pick_size = 3'($urandom_range(5));
    roll = $urandom_range(99);
    if (want_err >= 0) pick_err = 2'(want_err);
    else if (roll < error_percent / 2) pick_err = 2'd1;
    else if (roll < error_percent) pick_err = 2'd2;
    else pick_err = 2'd0;
    roll = $urandom_range(99);
    len_cap = (roll < 25) ? 0 : (roll < 65) ? 15 : (roll < 85) ? 63 : 255;
    if (len_cap > max_len) len_cap = max_len;
    if (pick_burst == AXI_WRAP) len_cap = 15;
    if (want_len >= 0) begin
      len_cap = want_len;
      if (want_burst < 0 && pick_burst == AXI_WRAP && !(want_len inside {1, 3, 7, 15})) begin
        pick_burst = AXI_INCR;
      end
      if (want_burst < 0 && pick_burst == AXI_FIXED && want_len > 15) pick_burst = AXI_INCR;
      if (want_size < 0 && pick_burst == AXI_INCR) begin
        while (((want_len + 1) << pick_size) > 4096) pick_size--;
      end
    end
  endfunction

  function void fill();
    int unsigned nbytes;
    int unsigned total;
    int unsigned offset;
    logic [63:0] lanes;

    // Address inside one 4 KB page
    nbytes = 1 << size;
    total  = (int'(len) + 1) * nbytes;
    addr   = {$urandom(), $urandom()};
    if (err_kind == 2'd1) addr[47:40] = REGION_SLVERR;
    else if (err_kind == 2'd2) addr[47:40] = REGION_DECERR;
    else if (addr[47:40] == REGION_SLVERR || addr[47:40] == REGION_DECERR) addr[47:40] = 8'h00;
    if (burst == AXI_INCR) begin
      offset = $urandom_range((4096 - total) / nbytes) * nbytes;
      if (!full_only && chance(30)) offset += $urandom_range(nbytes - 1);
      if (offset + total > 4096) offset = 4096 - total;
      addr[11:0] = 12'(offset);
    end else if (burst == AXI_WRAP) begin
      addr = addr & ~64'(nbytes - 1);
    end else begin
      if (chance(70)) addr = addr & ~64'(nbytes - 1);
    end
    lock = 1'b0;

    // Write beats: data everywhere, strobes only on active lanes
    wdata.delete();
    wstrb.delete();
    if (is_write) begin
      for (int n = 0; n <= int'(len); n++) begin
        lanes = beat_lanes(n);
        wdata.push_back(rand_beat());
        case (strobe_kind)
          2'd0, 2'd1: wstrb.push_back(lanes);
          2'd2: wstrb.push_back(lanes & rand_mask64());
          default: wstrb.push_back(chance(10) ? 64'h0 : lanes & rand_mask64());
        endcase
      end
    end
  endfunction

  function logic [63:0] beat_addr(input int n);
    logic [63:0] nbytes;
    logic [63:0] aligned;
    logic [63:0] wrap_size;
    logic [63:0] boundary;
    nbytes  = 64'(1) << size;
    aligned = addr & ~(nbytes - 1);
    if (burst == AXI_FIXED || n == 0) return addr;
    if (burst == AXI_WRAP) begin
      wrap_size = nbytes * (64'(len) + 1);
      boundary  = addr & ~(wrap_size - 1);
      return boundary + ((aligned - boundary + 64'(n) * nbytes) % wrap_size);
    end
    return aligned + 64'(n) * nbytes;
  endfunction

  // Active byte lanes of beat n
  function logic [63:0] beat_lanes(input int n);
    logic [63:0] a;
    int unsigned lower;
    int unsigned upper;
    logic [63:0] mask;
    a = beat_addr(n);
    lower = int'(a[5:0]);
    upper = int'((a & ~((64'(1) << size) - 1)) & 64'h3F) + (1 << size) - 1;
    mask = '0;
    for (int i = 0; i < 64; i++) if (i >= lower && i <= upper) mask[i] = 1'b1;
    return mask;
  endfunction

  function logic [1:0] resp();
    return region_resp(addr);
  endfunction

  function string describe();
    return $sformatf(
        "%s die %0d #%0d id %0d addr %h len %0d size %0d burst %0d",
        is_write ? "write" : "read",
        die,
        serial,
        id,
        addr,
        len,
        size,
        burst
    );
  endfunction
endclass

// ----------------------------------------------------------------------------
// Requests expected at the far manager, one direction
// ----------------------------------------------------------------------------
class hsd_tb_axi_model;
  int            dir;
  hsd_tb_axi_txn exp_aw       [256][$];
  hsd_tb_axi_txn exp_ar       [256][$];
  int unsigned   entries;
  int unsigned   delivered_aw;
  int unsigned   delivered_ar;
  int unsigned   lost;

  function new(int dir);
    this.dir = dir;
  endfunction

  function void expect_txn(hsd_tb_axi_txn t);
    if (t.is_write) exp_aw[t.id].push_back(t);
    else exp_ar[t.id].push_back(t);
    entries++;
  endfunction

  // Finds the request in its ID queue. Optional entries ahead of it were lost.
  function hsd_tb_axi_txn match(bit is_write, logic [7:0] id, logic [63:0] addr, logic [7:0] len,
                                logic [2:0] size, logic [1:0] burst, logic lock, logic [3:0] cache,
                                logic [2:0] prot, logic [3:0] qos, logic [3:0] region);
    hsd_tb_axi_txn t;
    int            found;
    int            depth;
    depth = is_write ? exp_aw[id].size() : exp_ar[id].size();
    found = -1;
    for (int i = 0; i < depth; i++) begin
      t = is_write ? exp_aw[id][i] : exp_ar[id][i];
      if (t.addr == addr && t.len == len && t.size == size && t.burst == burst &&
          t.lock == lock && t.cache == cache && t.prot == prot && t.qos == qos &&
          t.region == region) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      tb_check(0, $sformatf(
               "dir %0d: %s id %0d addr %h len %0d size %0d burst %0d at the manager matches no outstanding request (%0d queued for this ID)",
               dir,
               is_write ? "AW" : "AR",
               id,
               addr,
               len,
               size,
               burst,
               depth
               ));
      return null;
    end
    for (int i = 0; i < found; i++) begin
      t = is_write ? exp_aw[id][0] : exp_ar[id][0];
      if (!tb_passed(t.optional))
        tb_report($sformatf(
                  "dir %0d: %s overtaken by a later request of the same ID", dir, t.describe()));
      lost++;
      if (is_write) void'(exp_aw[id].pop_front());
      else void'(exp_ar[id].pop_front());
    end
    t = is_write ? exp_aw[id].pop_front() : exp_ar[id].pop_front();
    entries -= found + 1;
    delivered();
    if (is_write) delivered_aw++;
    else delivered_ar++;
    return t;
  endfunction

  function void mark_optional(bit dead);
    for (int id = 0; id < 256; id++) begin
      for (int i = 0; i < exp_aw[id].size(); i++) begin
        exp_aw[id][i].optional = 1'b1;
        if (dead) exp_aw[id][i].dead = 1'b1;
      end
      for (int i = 0; i < exp_ar[id].size(); i++) begin
        exp_ar[id][i].optional = 1'b1;
        if (dead) exp_ar[id][i].dead = 1'b1;
      end
    end
  endfunction

  // Drops entries that can no longer arrive
  // Drops entries that can no longer arrive. Entries taken at a change of the
  // link state stay, because they belong to the new link.
  function bit stale(hsd_tb_axi_txn t, bit optional_only);
    return !optional_only || (t.optional && !t.maybe);
  endfunction

  function void flush(bit optional_only);
    hsd_tb_axi_txn keep[$];
    for (int id = 0; id < 256; id++) begin
      keep.delete();
      for (int i = 0; i < exp_aw[id].size(); i++) begin
        if (!stale(exp_aw[id][i], optional_only)) keep.push_back(exp_aw[id][i]);
      end
      lost += exp_aw[id].size() - keep.size();
      entries -= exp_aw[id].size() - keep.size();
      exp_aw[id] = keep;
      keep.delete();
      for (int i = 0; i < exp_ar[id].size(); i++) begin
        if (!stale(exp_ar[id][i], optional_only)) keep.push_back(exp_ar[id][i]);
      end
      lost += exp_ar[id].size() - keep.size();
      entries -= exp_ar[id].size() - keep.size();
      exp_ar[id] = keep;
    end
  endfunction

  function void flush_dead();
    hsd_tb_axi_txn keep[$];
    for (int id = 0; id < 256; id++) begin
      keep.delete();
      for (int i = 0; i < exp_aw[id].size(); i++) begin
        if (!exp_aw[id][i].dead) keep.push_back(exp_aw[id][i]);
      end
      lost += exp_aw[id].size() - keep.size();
      entries -= exp_aw[id].size() - keep.size();
      exp_aw[id] = keep;
      keep.delete();
      for (int i = 0; i < exp_ar[id].size(); i++) begin
        if (!exp_ar[id][i].dead) keep.push_back(exp_ar[id][i]);
      end
      lost += exp_ar[id].size() - keep.size();
      entries -= exp_ar[id].size() - keep.size();
      exp_ar[id] = keep;
    end
  endfunction

  // Any entry that must still arrive. The environment asks at every edge.
  function bit pending();
    if (entries == 0) return 1'b0;
    for (int id = 0; id < 256; id++) begin
      for (int i = 0; i < exp_aw[id].size(); i++) if (!exp_aw[id][i].optional) return 1'b1;
      for (int i = 0; i < exp_ar[id].size(); i++) if (!exp_ar[id][i].optional) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void final_check();
    for (int id = 0; id < 256; id++) begin
      for (int i = 0; i < exp_aw[id].size(); i++) begin
        if (!tb_passed(exp_aw[id][i].optional))
          tb_report($sformatf("dir %0d: %s never reached the manager", dir, exp_aw[id][i].describe()
                    ));
      end
      for (int i = 0; i < exp_ar[id].size(); i++) begin
        if (!tb_passed(exp_ar[id][i].optional))
          tb_report($sformatf("dir %0d: %s never reached the manager", dir, exp_ar[id][i].describe()
                    ));
      end
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Die status seen by the agents
// ----------------------------------------------------------------------------
class hsd_tb_die_state;
  int          die;
  bit          rst_pre;
  bit          rst_next;
  bit          rst_last;
  int unsigned reset_edges;
  bit          link_up;
  bit          ever_up;
  longint      last_change;
  int unsigned link_falls;
  int unsigned resets;
  // A link-down is possible from a reset of either die until this die is up again
  bit          down_window;

  // Edges since the first one that sampled i_rst_n high (edge R), and the
  // edge after which the fabric first presents a transfer
  int unsigned run_edges;
  int          first_offset;

  function new(int die);
    this.die = die;
  endfunction

  // Ready, valid and credit outputs are low at edges F+3 to R+2
  function bit quiet();
    if (!rst_pre) return reset_edges >= 3;
    return run_edges <= 2;
  endfunction

  // Edge of this step counted from R, with R-1 as -1
  function int offset();
    return rst_pre ? int'(run_edges) : -1;
  endfunction

  function bit may_present();
    return rst_next && offset() >= first_offset;
  endfunction

  function bit near_change(int unsigned tolerance);
    return (g_cycle - last_change) <= longint'(tolerance);
  endfunction
endclass

localparam int unsigned LINK_TOLERANCE = 2;

// ----------------------------------------------------------------------------
// Master on the subordinate port
// ----------------------------------------------------------------------------
class hsd_tb_axi_master;
  virtual hsd_tb_axi_if #(8, 64, 1'b1)         vif;
  hsd_tb_cfg                                   cfg;
  hsd_tb_die_state                             st;
  hsd_tb_axi_model                             model;
  int                                          die;

  hsd_tb_axi_txn                               aw_q           [  $];
  hsd_tb_axi_txn                               w_q            [  $];
  hsd_tb_axi_txn                               ar_q           [  $];
  hsd_tb_axi_txn                               aw_cur;
  hsd_tb_axi_txn                               w_cur;
  hsd_tb_axi_txn                               ar_cur;
  bit                                          w_valid;
  int unsigned                                 aw_wait;
  int unsigned                                 ar_wait;
  hsd_tb_axi_txn                               out_wr         [256] [$];
  hsd_tb_axi_txn                               out_rd         [256] [$];
  int unsigned                                 outstanding;
  int unsigned                                 serial;
  hsd_tb_axi_txn                               first_cycle    [  $];
  hsd_tb_axi_txn                               recent         [  $];

  // Counters
  int unsigned                                 accepted_count;
  bit                                          b_held;
  logic                                [  9:0] b_held_value;
  bit                                          r_held;
  logic                                [522:0] r_held_value;
  int unsigned                                 writes_done;
  int unsigned                                 reads_done;
  int unsigned                                 slverr_seen;
  longint unsigned                             r_beats_total;
  longint unsigned                             read_bytes;
  longint unsigned                             write_bytes;
  longint                                      max_latency;
  longint                                      last_progress;

  function new(int die, virtual hsd_tb_axi_if #(8, 64, 1'b1) vif, hsd_tb_cfg cfg,
               hsd_tb_die_state st, hsd_tb_axi_model model);
    this.die = die;
    this.vif = vif;
    this.cfg = cfg;
    this.st = st;
    this.model = model;
  endfunction

  function hsd_tb_axi_txn make(bit force_kind = 0, bit is_write = 0);
    return make_shape(force_kind ? int'(is_write) : -1, -1, -1, -1, -1);
  endfunction

  // Fields given as -1 are drawn at random
  function hsd_tb_axi_txn make_shape(int is_write, int burst, int size, int len, int err);
    hsd_tb_axi_txn t;
    t = new();
    t.id_pool = cfg.id_pool;
    t.max_len = cfg.max_len;
    t.write_percent = cfg.write_percent;
    t.error_percent = cfg.error_percent;
    t.full_only = cfg.full_only;
    t.want_write = is_write;
    t.want_burst = burst;
    t.want_size = size;
    t.want_len = len;
    t.want_err = err;
    if (!t.draw()) tb_check(0, "AXI transaction has no legal shape");
    return t;
  endfunction

  function void push(hsd_tb_axi_txn t);
    t.die = die;
    t.serial = serial++;
    t.w_first = t.is_write && chance(cfg.w_first_percent);
    t.aw_delay = chance(50) ? 0 : $urandom_range(8);
    t.w_delay = $urandom_range(cfg.aw_lead_max);
    if (t.is_write) begin
      aw_q.push_back(t);
      w_q.push_back(t);
    end else begin
      ar_q.push_back(t);
    end
  endfunction

  // Presented in the first cycle the port leaves reset
  function void push_first(hsd_tb_axi_txn t);
    t.die = die;
    t.serial = serial++;
    t.w_first = 1'b0;
    t.aw_delay = 0;
    t.w_delay = 0;
    t.first_access = 1'b1;
    first_cycle.push_back(t);
    if (t.is_write) begin
      aw_q.push_front(t);
      w_q.push_front(t);
    end else begin
      ar_q.push_front(t);
    end
  endfunction

  function int unsigned queued();
    return aw_q.size() + ar_q.size() + w_q.size();
  endfunction

  function bit idle();
    return queued() == 0 && aw_cur == null && ar_cur == null && w_cur == null && outstanding == 0;
  endfunction

  // Classifies a request at its handshake
  function void accept(hsd_tb_axi_txn t);
    t.accepted = 1'b1;
    t.accept_cycle = g_cycle;
    if (st.near_change(LINK_TOLERANCE)) begin
      t.maybe = 1'b1;
      t.optional = 1'b1;
      model.expect_txn(t);
    end else if (!st.link_up) begin
      t.slverr_expected = 1'b1;
      if (!tb_passed(!st.ever_up || st.down_window))
        tb_report($sformatf("die %0d: %s accepted while the link was retraining", die, t.describe()
                  ));
    end else begin
      if (st.down_window) begin
        t.cut = 1'b1;
        t.optional = 1'b1;
      end
      model.expect_txn(t);
    end
    outstanding++;
    accepted_count++;
    while (recent.size() > 0 && g_cycle - recent[0].accept_cycle > longint'(LINK_TOLERANCE)) begin
      void'(recent.pop_front());
    end
    recent.push_back(t);
    if (t.is_write) out_wr[t.id].push_back(t);
    else out_rd[t.id].push_back(t);
  endfunction

  // The port may follow o_link_up a cycle or two apart, so a request taken
  // just before a change of the link state may see either state.
  function void link_changed();
    foreach (recent[i]) begin
      if (g_cycle - recent[i].accept_cycle <= longint'(LINK_TOLERANCE) && !recent[i].maybe) begin
        recent[i].maybe = 1'b1;
        recent[i].optional = 1'b1;
        if (recent[i].slverr_expected) begin
          recent[i].slverr_expected = 1'b0;
          model.expect_txn(recent[i]);
        end
      end
    end
  endfunction

  // Every outstanding request may now end in SLVERR
  function void cut_outstanding();
    for (int id = 0; id < 256; id++) begin
      for (int i = 0; i < out_wr[id].size(); i++) out_wr[id][i].cut = 1'b1;
      for (int i = 0; i < out_rd[id].size(); i++) out_rd[id][i].cut = 1'b1;
    end
  endfunction

  function void abandon();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    aw_cur  = null;
    w_cur   = null;
    ar_cur  = null;
    w_valid = 1'b0;
    b_held  = 1'b0;
    r_held  = 1'b0;
    for (int id = 0; id < 256; id++) begin
      out_wr[id].delete();
      out_rd[id].delete();
    end
    outstanding = 0;
    recent.delete();
  endfunction

  function void complete(hsd_tb_axi_txn t);
    longint latency;
    t.done_cycle = g_cycle;
    latency = g_cycle - t.accept_cycle;
    if (latency > max_latency && !t.slverr_expected && !t.cut) max_latency = latency;
    outstanding--;
    last_progress = g_cycle;
    delivered();
  endfunction

  function void check_b();
    hsd_tb_axi_txn t;
    logic [1:0]    expected;
    if (out_wr[vif.bid].size() == 0) begin
      tb_check(0, $sformatf("die %0d: B id %0d with no outstanding write", die, vif.bid));
      return;
    end
    t = out_wr[vif.bid].pop_front();
    expected = t.resp();
    if (!tb_passed(t.w_sent == int'(t.len) + 1))
      tb_report(
          $sformatf(
          "die %0d: B for %s after %0d of %0d W beats", die, t.describe(), t.w_sent, int'(t.len) + 1
          ));
    if (t.slverr_expected) begin
      if (!tb_passed(vif.bresp == AXI_SLVERR))
        tb_report($sformatf(
                  "die %0d: %s accepted while down got BRESP %0d, expected SLVERR",
                  die,
                  t.describe(),
                  vif.bresp
                  ));
    end else if (t.maybe || t.cut) begin
      if (!tb_passed(vif.bresp == AXI_SLVERR || vif.bresp == expected))
        tb_report($sformatf("die %0d: cut %s got BRESP %0d", die, t.describe(), vif.bresp));
    end else begin
      if (!tb_passed(vif.bresp == expected))
        tb_report($sformatf(
                  "die %0d: %s got BRESP %0d, expected %0d", die, t.describe(), vif.bresp, expected
                  ));
    end
    if (vif.bresp == AXI_SLVERR && expected != AXI_SLVERR) slverr_seen++;
    writes_done++;
    write_bytes += (int'(t.len) + 1) << t.size;
    complete(t);
  endfunction

  function void check_r();
    hsd_tb_axi_txn         t;
    logic          [  1:0] expected;
    logic          [ 63:0] lanes;
    logic          [511:0] pattern;
    bit                    data_ok;
    int                    n;
    if (out_rd[vif.rid].size() == 0) begin
      tb_check(0, $sformatf("die %0d: R id %0d with no outstanding read", die, vif.rid));
      return;
    end
    t = out_rd[vif.rid][0];
    n = int'(t.r_beats);
    expected = t.resp();
    lanes = t.beat_lanes(n);
    pattern = read_pattern(t.id, t.addr, t.len, t.size, t.burst, n);
    data_ok = (byte_select(vif.rdata, lanes) == byte_select(pattern, lanes));
    if (!tb_passed(vif.rlast == (n == int'(t.len))))
      tb_report($sformatf("die %0d: %s beat %0d has RLAST %0b", die, t.describe(), n, vif.rlast));
    if (t.slverr_expected) begin
      if (!tb_passed(vif.rresp == AXI_SLVERR && vif.rdata == '0))
        tb_report($sformatf(
                  "die %0d: %s accepted while down got RRESP %0d data %h, expected SLVERR and zero",
                  die,
                  t.describe(),
                  vif.rresp,
                  vif.rdata[63:0]
                  ));
    end else if ((t.maybe || t.cut) && vif.rresp == AXI_SLVERR) begin
      if (!tb_passed(expected == AXI_SLVERR || vif.rdata == '0))
        tb_report($sformatf(
                  "die %0d: cut %s beat %0d has SLVERR with data %h, expected zero",
                  die,
                  t.describe(),
                  n,
                  vif.rdata[63:0]
                  ));
    end else begin
      if (!tb_passed(vif.rresp == expected))
        tb_report($sformatf(
                  "die %0d: %s beat %0d got RRESP %0d, expected %0d",
                  die,
                  t.describe(),
                  n,
                  vif.rresp,
                  expected
                  ));
      if (expected == AXI_OKAY) begin
        if (!tb_passed(data_ok))
          tb_report($sformatf(
                    "die %0d: %s beat %0d data %h, expected %h on lanes %h",
                    die,
                    t.describe(),
                    n,
                    vif.rdata,
                    pattern,
                    lanes
                    ));
      end
    end
    if (vif.rresp == AXI_SLVERR && expected != AXI_SLVERR) slverr_seen++;
    t.r_beats++;
    r_beats_total++;
    delivered();
    if (n == int'(t.len)) begin
      void'(out_rd[vif.rid].pop_front());
      reads_done++;
      read_bytes += (int'(t.len) + 1) << t.size;
      complete(t);
    end
  endfunction

  // Ports that must be quiet in reset
  function void check_reset_outputs();
    if (!tb_passed(!vif.awready && !vif.wready && !vif.arready && !vif.bvalid && !vif.rvalid))
      tb_report($sformatf(
                "die %0d: subordinate port shows ready or valid in reset (aw %0b w %0b ar %0b b %0b r %0b)",
                die,
                vif.awready,
                vif.wready,
                vif.arready,
                vif.bvalid,
                vif.rvalid
                ));
  endfunction

  function void observe();
    if (vif.awvalid && vif.awready) begin
      accept(aw_cur);
      aw_cur = null;
    end
    if (vif.arvalid && vif.arready) begin
      accept(ar_cur);
      ar_cur = null;
    end
    if (vif.wvalid && vif.wready) begin
      if (!tb_passed(st.link_up || st.near_change(LINK_TOLERANCE) || !st.ever_up || st.down_window))
        tb_report($sformatf("die %0d: W beat accepted while the link was retraining", die));
      w_cur.w_sent++;
      w_valid = 1'b0;
      if (w_cur.w_sent == int'(w_cur.len) + 1) w_cur = null;
    end
    if (!tb_passed(!$isunknown({vif.bvalid, vif.rvalid, vif.awready, vif.wready, vif.arready})))
      tb_report($sformatf(
                "die %0d: subordinate handshake outputs unknown (aw %b w %b ar %b b %b r %b)",
                die,
                vif.awready,
                vif.wready,
                vif.arready,
                vif.bvalid,
                vif.rvalid
                ));
    if (b_held) begin
      if (!tb_passed(vif.bvalid && {vif.bid, vif.bresp} == b_held_value))
        tb_report($sformatf("die %0d: B changed or withdrawn before BREADY", die));
    end
    if (r_held) begin
      if (!tb_passed(vif.rvalid && {vif.rid, vif.rresp, vif.rlast, vif.rdata} == r_held_value))
        tb_report($sformatf("die %0d: R changed or withdrawn before RREADY", die));
    end
    b_held = vif.bvalid && !vif.bready;
    b_held_value = {vif.bid, vif.bresp};
    r_held = vif.rvalid && !vif.rready;
    r_held_value = {vif.rid, vif.rresp, vif.rlast, vif.rdata};
    if (vif.bvalid && vif.bready) check_b();
    if (vif.rvalid && vif.rready) check_r();
  endfunction

  // Payload fields carry random values whenever their valid is low
  function void scramble_aw();
    vif.awid_nxt     = 8'($urandom());
    vif.awaddr_nxt   = {$urandom(), $urandom()};
    vif.awlen_nxt    = 8'($urandom());
    vif.awsize_nxt   = 3'($urandom());
    vif.awburst_nxt  = 2'($urandom());
    vif.awlock_nxt   = 1'($urandom());
    vif.awcache_nxt  = 4'($urandom());
    vif.awprot_nxt   = 3'($urandom());
    vif.awqos_nxt    = 4'($urandom());
    vif.awregion_nxt = 4'($urandom());
  endfunction

  function void scramble_ar();
    vif.arid_nxt     = 8'($urandom());
    vif.araddr_nxt   = {$urandom(), $urandom()};
    vif.arlen_nxt    = 8'($urandom());
    vif.arsize_nxt   = 3'($urandom());
    vif.arburst_nxt  = 2'($urandom());
    vif.arlock_nxt   = 1'($urandom());
    vif.arcache_nxt  = 4'($urandom());
    vif.arprot_nxt   = 3'($urandom());
    vif.arqos_nxt    = 4'($urandom());
    vif.arregion_nxt = 4'($urandom());
  endfunction

  function void scramble_w();
    vif.wdata_nxt = rand_beat();
    vif.wstrb_nxt = rand_mask64();
    vif.wlast_nxt = 1'($urandom());
  endfunction

  // Valids toggle in reset to show that nothing is taken, and are low from
  // the last reset cycle until the fabric may present its first transfer.
  function void drive_idle();
    vif.awvalid_nxt = !st.rst_last && !st.rst_next && chance(50);
    vif.wvalid_nxt  = !st.rst_last && !st.rst_next && chance(50);
    vif.arvalid_nxt = !st.rst_last && !st.rst_next && chance(50);
    vif.bready_nxt  = chance(50);
    vif.rready_nxt  = chance(50);
    scramble_aw();
    scramble_ar();
    scramble_w();
  endfunction

  function void drive();
    hsd_tb_axi_txn t;

    // AW
    if (aw_cur == null && aw_q.size() > 0) begin
      t = aw_q[0];
      if (!t.w_first || t.w_started) begin
        if (aw_wait >= t.aw_delay) begin
          aw_cur = aw_q.pop_front();
          aw_cur.aw_presented = 1'b1;
          aw_cur.aw_present_cycle = g_cycle;
          aw_wait = 0;
        end else begin
          aw_wait++;
        end
      end
    end
    vif.awvalid_nxt = (aw_cur != null);
    if (aw_cur != null) begin
      vif.awid_nxt     = aw_cur.id;
      vif.awaddr_nxt   = aw_cur.addr;
      vif.awlen_nxt    = aw_cur.len;
      vif.awsize_nxt   = aw_cur.size;
      vif.awburst_nxt  = aw_cur.burst;
      vif.awlock_nxt   = aw_cur.lock;
      vif.awcache_nxt  = aw_cur.cache;
      vif.awprot_nxt   = aw_cur.prot;
      vif.awqos_nxt    = aw_cur.qos;
      vif.awregion_nxt = aw_cur.region;
    end else begin
      scramble_aw();
    end

    // W
    if (w_cur == null && w_q.size() > 0) begin
      t = w_q[0];
      if (t.w_first || (t.aw_presented && g_cycle - t.aw_present_cycle >= longint'(t.w_delay))) begin
        w_cur = w_q.pop_front();
        w_cur.w_started = 1'b1;
      end
    end
    if (w_cur != null && !w_valid) w_valid = w_cur.first_access || chance(85);
    vif.wvalid_nxt = w_valid;
    if (w_valid) begin
      vif.wdata_nxt = w_cur.wdata[w_cur.w_sent];
      vif.wstrb_nxt = w_cur.wstrb[w_cur.w_sent];
      vif.wlast_nxt = (w_cur.w_sent == int'(w_cur.len));
    end else begin
      scramble_w();
    end

    // AR
    if (ar_cur == null && ar_q.size() > 0) begin
      if (ar_wait >= ar_q[0].aw_delay) begin
        ar_cur  = ar_q.pop_front();
        ar_wait = 0;
      end else begin
        ar_wait++;
      end
    end
    vif.arvalid_nxt = (ar_cur != null);
    if (ar_cur != null) begin
      vif.arid_nxt     = ar_cur.id;
      vif.araddr_nxt   = ar_cur.addr;
      vif.arlen_nxt    = ar_cur.len;
      vif.arsize_nxt   = ar_cur.size;
      vif.arburst_nxt  = ar_cur.burst;
      vif.arlock_nxt   = ar_cur.lock;
      vif.arcache_nxt  = ar_cur.cache;
      vif.arprot_nxt   = ar_cur.prot;
      vif.arqos_nxt    = ar_cur.qos;
      vif.arregion_nxt = ar_cur.region;
    end else begin
      scramble_ar();
    end

    vif.bready_nxt = chance(cfg.bready_percent);
    vif.rready_nxt = chance(cfg.rready_percent);
  endfunction

  function void step();
    if (st.quiet()) check_reset_outputs();
    if (st.rst_pre) observe();
    if (!st.rst_next) begin
      if (st.rst_pre) abandon();
      drive_idle();
    end else if (!st.may_present()) begin
      drive_idle();
    end else begin
      drive();
    end
    vif.drive_count++;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Memory slave on the manager port
// ----------------------------------------------------------------------------
class hsd_tb_axi_aw_rec;
  hsd_tb_axi_txn t;
  logic [7:0]    id;
  logic [63:0]   addr;
  logic [7:0]    len;
  int unsigned   falls;
endclass

class hsd_tb_axi_w_rec;
  logic [511:0] data[$];
  logic [63:0] strb[$];
  int unsigned first_falls;
  int unsigned last_falls;
endclass

class hsd_tb_axi_rsp;
  logic        [ 7:0] id;
  logic        [ 1:0] resp;
  longint             ready_cycle;
  // Reads only
  bit                 is_read;
  logic        [63:0] addr;
  logic        [ 7:0] len;
  logic        [ 2:0] size;
  logic        [ 1:0] burst;
  int unsigned        beat;
endclass

class hsd_tb_axi_slave;
  typedef enum int {
    OW_IDLE,
    OW_ADDR,
    OW_DATA,
    OW_RESP
  } one_write_e;

  virtual hsd_tb_axi_if #(8, 64, 1'b0)         vif;
  hsd_tb_cfg                                   cfg;
  hsd_tb_die_state                             st;
  hsd_tb_axi_model                             model;
  int                                          die;

  hsd_tb_axi_aw_rec                            aw_pend            [$];
  hsd_tb_axi_w_rec                             w_pend             [$];
  hsd_tb_axi_w_rec                             w_build;
  hsd_tb_axi_rsp                               b_list             [$];
  hsd_tb_axi_rsp                               r_list             [$];
  hsd_tb_axi_rsp                               b_cur;
  hsd_tb_axi_rsp                               r_cur;
  bit                                          r_valid;
  one_write_e                                  ow_state;
  bit                                          aw_waiting;
  bit                                          ar_waiting;
  bit                                          w_waiting;
  int unsigned                                 aw_presented;
  bit                                          aw_claimed;
  bit                                          ar_claimed;
  hsd_tb_axi_txn                               aw_claim;
  int unsigned                                 w_bursts_presented;
  logic                                [100:0] aw_held_value;
  logic                                [100:0] ar_held_value;
  logic                                [576:0] w_held_value;

  function logic [100:0] aw_value();
    return {
      vif.awid,
      vif.awaddr,
      vif.awlen,
      vif.awsize,
      vif.awburst,
      vif.awlock,
      vif.awcache,
      vif.awprot,
      vif.awqos,
      vif.awregion
    };
  endfunction

  function logic [100:0] ar_value();
    return {
      vif.arid,
      vif.araddr,
      vif.arlen,
      vif.arsize,
      vif.arburst,
      vif.arlock,
      vif.arcache,
      vif.arprot,
      vif.arqos,
      vif.arregion
    };
  endfunction

  int unsigned     writes;
  int unsigned     reads;
  int unsigned     zero_beats;
  longint unsigned w_beats;
  longint unsigned beats_matched;

  function new(int die, virtual hsd_tb_axi_if #(8, 64, 1'b0) vif, hsd_tb_cfg cfg,
               hsd_tb_die_state st, hsd_tb_axi_model model);
    this.die = die;
    this.vif = vif;
    this.cfg = cfg;
    this.st = st;
    this.model = model;
  endfunction

  function bit idle();
    return aw_pend.size() == 0 && w_pend.size() == 0 && w_build == null && b_list.size() == 0 &&
           r_list.size() == 0 && b_cur == null && r_cur == null;
  endfunction

  function void abandon();
    aw_pend.delete();
    w_pend.delete();
    w_build = null;
    b_list.delete();
    r_list.delete();
    b_cur = null;
    r_cur = null;
    r_valid = 1'b0;
    ow_state = OW_IDLE;
    aw_waiting = 1'b0;
    ar_waiting = 1'b0;
    w_waiting = 1'b0;
    aw_presented = 0;
    aw_claimed = 1'b0;
    ar_claimed = 1'b0;
    w_bursts_presented = 0;
  endfunction

  // Joins write bursts to addresses in arrival order, as AXI4 requires
  function void pair_writes();
    hsd_tb_axi_aw_rec a;
    hsd_tb_axi_w_rec  w;
    hsd_tb_axi_rsp    r;
    bit               zero_ok;
    while (aw_pend.size() > 0 && w_pend.size() > 0) begin
      a = aw_pend.pop_front();
      w = w_pend.pop_front();
      if (!tb_passed(w.data.size() == int'(a.len) + 1))
        tb_report($sformatf(
                  "die %0d: write burst of %0d beats for AW id %0d len %0d",
                  die,
                  w.data.size(),
                  a.id,
                  a.len
                  ));
      if (a.t != null && w.data.size() == int'(a.len) + 1) begin
        zero_ok = a.t.cut || a.t.optional || w.first_falls != w.last_falls ||
                  a.falls != w.last_falls;
        for (int n = 0; n <= int'(a.len); n++) begin
          if (w.strb[n] == a.t.wstrb[n] && byte_select(
                  w.data[n], w.strb[n]
              ) == byte_select(
                  a.t.wdata[n], w.strb[n]
              )) begin
            beats_matched++;
          end else if (zero_ok && w.strb[n] == '0) begin
            zero_beats++;
          end else begin
            tb_check(0, $sformatf(
                     "die %0d: %s beat %0d arrived with strobes %h data %h, sent %h %h",
                     die,
                     a.t.describe(),
                     n,
                     w.strb[n],
                     w.data[n],
                     a.t.wstrb[n],
                     a.t.wdata[n]
                     ));
          end
        end
      end
      r = new();
      r.id = a.id;
      r.resp = region_resp(a.addr);
      r.ready_cycle = g_cycle + $urandom_range(cfg.slave_latency);
      b_list.push_back(r);
      writes++;
      if (cfg.one_write_slave) ow_state = OW_RESP;
    end
  endfunction

  // Oldest entry of a random ID among those due
  function int pick(ref hsd_tb_axi_rsp list[$]);
    bit seen[256];
    int choices[$];
    foreach (list[i]) begin
      if (!seen[list[i].id]) begin
        seen[list[i].id] = 1'b1;
        if (list[i].ready_cycle <= g_cycle) choices.push_back(i);
      end
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function void check_reset_outputs();
    if (!tb_passed(!vif.awvalid && !vif.wvalid && !vif.arvalid && !vif.bready && !vif.rready))
      tb_report($sformatf("die %0d: manager port shows valid or ready in reset", die));
  endfunction

  // An address already offered stays offered after a link-down, so it is
  // matched before the entries that can no longer arrive are dropped.
  function void claim_waiting();
    if (aw_waiting && !aw_claimed) begin
      aw_claim = model.match(
          1'b1,
          vif.awid,
          vif.awaddr,
          vif.awlen,
          vif.awsize,
          vif.awburst,
          vif.awlock,
          vif.awcache,
          vif.awprot,
          vif.awqos,
          vif.awregion
      );
      aw_claimed = 1'b1;
    end
    if (ar_waiting && !ar_claimed) begin
      void'(model.match(
          1'b0,
          vif.arid,
          vif.araddr,
          vif.arlen,
          vif.arsize,
          vif.arburst,
          vif.arlock,
          vif.arcache,
          vif.arprot,
          vif.arqos,
          vif.arregion
      ));
      ar_claimed = 1'b1;
    end
  endfunction

  function void observe();
    hsd_tb_axi_aw_rec a;
    hsd_tb_axi_rsp    r;

    if (!tb_passed(!$isunknown({vif.awvalid, vif.wvalid, vif.arvalid, vif.bready, vif.rready})))
      tb_report($sformatf(
                "die %0d: manager handshake outputs unknown (aw %b w %b ar %b b %b r %b)",
                die,
                vif.awvalid,
                vif.wvalid,
                vif.arvalid,
                vif.bready,
                vif.rready
                ));

    // Nothing new is issued unless the link is up
    if (!st.link_up && !st.near_change(LINK_TOLERANCE)) begin
      if (!tb_passed(!(vif.awvalid && !aw_waiting)))
        tb_report($sformatf("die %0d: manager issued a new AW while the link is not up", die));
      if (!tb_passed(!(vif.arvalid && !ar_waiting)))
        tb_report($sformatf("die %0d: manager issued a new AR while the link is not up", die));
    end
    if (aw_waiting) begin
      if (!tb_passed(vif.awvalid && aw_value() == aw_held_value))
        tb_report($sformatf("die %0d: manager AW changed or withdrawn before AWREADY", die));
    end
    if (ar_waiting) begin
      if (!tb_passed(vif.arvalid && ar_value() == ar_held_value))
        tb_report($sformatf("die %0d: manager AR changed or withdrawn before ARREADY", die));
    end
    if (w_waiting) begin
      if (!tb_passed(vif.wvalid && {vif.wdata, vif.wstrb, vif.wlast} == w_held_value))
        tb_report($sformatf("die %0d: manager W changed or withdrawn before WREADY", die));
    end
    // WVALID of a burst follows the AWVALID of that burst
    if (vif.wvalid && !w_waiting && w_build == null) begin
      if (!tb_passed(w_bursts_presented < aw_presented))
        tb_report($sformatf(
                  "die %0d: manager raised WVALID of burst %0d before its AWVALID",
                  die,
                  w_bursts_presented
                  ));
      w_bursts_presented++;
    end
    if (vif.awvalid && !aw_waiting) aw_presented++;

    aw_waiting = vif.awvalid && !vif.awready;
    ar_waiting = vif.arvalid && !vif.arready;
    w_waiting = vif.wvalid && !vif.wready;
    aw_held_value = aw_value();
    ar_held_value = ar_value();
    w_held_value = {vif.wdata, vif.wstrb, vif.wlast};
    if (vif.awvalid && vif.awready) begin
      a = new();
      a.id = vif.awid;
      a.addr = vif.awaddr;
      a.len = vif.awlen;
      a.falls = st.link_falls;
      if (aw_claimed) a.t = aw_claim;
      else
        a.t = model.match(
            1'b1,
            vif.awid,
            vif.awaddr,
            vif.awlen,
            vif.awsize,
            vif.awburst,
            vif.awlock,
            vif.awcache,
            vif.awprot,
            vif.awqos,
            vif.awregion
        );
      aw_pend.push_back(a);
      aw_claimed = 1'b0;
      if (cfg.one_write_slave) ow_state = OW_DATA;
    end
    if (vif.wvalid && vif.wready) begin
      if (w_build == null) begin
        w_build = new();
        w_build.first_falls = st.link_falls;
      end
      w_beats++;
      delivered();
      w_build.data.push_back(vif.wdata);
      w_build.strb.push_back(vif.wstrb);
      if (vif.wlast || w_build.data.size() > 256) begin
        if (!tb_passed(vif.wlast))
          tb_report($sformatf("die %0d: write burst runs past 256 beats", die));
        w_build.last_falls = st.link_falls;
        w_pend.push_back(w_build);
        w_build = null;
      end
    end
    pair_writes();
    if (vif.arvalid && vif.arready) begin
      r = new();
      r.is_read = 1'b1;
      r.id = vif.arid;
      r.addr = vif.araddr;
      r.len = vif.arlen;
      r.size = vif.arsize;
      r.burst = vif.arburst;
      r.resp = region_resp(vif.araddr);
      r.ready_cycle = g_cycle + $urandom_range(cfg.slave_latency);
      if (!ar_claimed) begin
        void'(model.match(
            1'b0,
            vif.arid,
            vif.araddr,
            vif.arlen,
            vif.arsize,
            vif.arburst,
            vif.arlock,
            vif.arcache,
            vif.arprot,
            vif.arqos,
            vif.arregion
        ));
      end
      ar_claimed = 1'b0;
      r_list.push_back(r);
      reads++;
    end
    if (vif.bvalid && vif.bready) begin
      b_cur = null;
      if (cfg.one_write_slave) ow_state = OW_IDLE;
    end
    if (vif.rvalid && vif.rready) begin
      r_valid = 1'b0;
      if (r_cur.beat == int'(r_cur.len)) r_cur = null;
      else r_cur.beat++;
    end
  endfunction

  function void drive();
    int index;

    // Address and data acceptance
    if (cfg.one_write_slave) begin
      if (ow_state == OW_IDLE && vif.wvalid) ow_state = OW_ADDR;
      vif.awready_nxt = (ow_state == OW_ADDR) && chance(cfg.slave_ready_pct);
      vif.wready_nxt  = (ow_state == OW_DATA) && chance(cfg.slave_ready_pct);
    end else begin
      vif.awready_nxt = chance(cfg.slave_ready_pct);
      vif.wready_nxt  = chance(cfg.slave_ready_pct);
    end
    vif.arready_nxt = chance(cfg.slave_ready_pct);

    // B
    if (b_cur == null) begin
      index = pick(b_list);
      if (index >= 0) begin
        b_cur = b_list[index];
        b_list.delete(index);
      end
    end
    vif.bvalid_nxt = (b_cur != null);
    if (b_cur != null) begin
      vif.bid_nxt   = b_cur.id;
      vif.bresp_nxt = b_cur.resp;
    end else begin
      vif.bid_nxt   = 8'($urandom());
      vif.bresp_nxt = 2'($urandom());
    end

    // R, one burst at a time
    if (r_cur == null) begin
      index = pick(r_list);
      if (index >= 0) begin
        r_cur = r_list[index];
        r_list.delete(index);
      end
    end
    if (r_cur != null && !r_valid) r_valid = chance(cfg.slave_ready_pct);
    vif.rvalid_nxt = r_valid;
    if (r_valid) begin
      vif.rid_nxt = r_cur.id;
      vif.rdata_nxt =
          read_pattern(r_cur.id, r_cur.addr, r_cur.len, r_cur.size, r_cur.burst, int'(r_cur.beat));
      vif.rresp_nxt = r_cur.resp;
      vif.rlast_nxt = (r_cur.beat == int'(r_cur.len));
    end else begin
      vif.rid_nxt   = 8'($urandom());
      vif.rdata_nxt = rand_beat();
      vif.rresp_nxt = 2'($urandom());
      vif.rlast_nxt = 1'($urandom());
    end
  endfunction

  function void drive_idle();
    vif.awready_nxt = chance(50);
    vif.wready_nxt  = chance(50);
    vif.arready_nxt = chance(50);
    vif.bvalid_nxt  = !st.rst_last && !st.rst_next && chance(50);
    vif.rvalid_nxt  = !st.rst_last && !st.rst_next && chance(50);
    vif.bid_nxt     = 8'($urandom());
    vif.bresp_nxt   = 2'($urandom());
    vif.rid_nxt     = 8'($urandom());
    vif.rdata_nxt   = rand_beat();
    vif.rresp_nxt   = 2'($urandom());
    vif.rlast_nxt   = 1'($urandom());
  endfunction

  function void step();
    if (st.quiet()) check_reset_outputs();
    if (st.rst_pre) observe();
    if (!st.rst_next) begin
      if (st.rst_pre) abandon();
      drive_idle();
    end else if (!st.may_present()) begin
      drive_idle();
    end else begin
      drive();
    end
    vif.drive_count++;
  endfunction
endclass
