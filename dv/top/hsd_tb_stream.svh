// ============================================================================
// hsd_tb_stream.svh : stream frames, model and agent
// ============================================================================

class hsd_tb_st_frame;
  int unsigned         nbeats;
  bit          [  1:0] keep_kind;
  int unsigned         max_beats            = 40;
  bit                  full_keep            = 0;
  logic        [511:0] data            [$];
  logic        [ 63:0] keep            [$];
  int unsigned         serial;
  int unsigned         sent_beats;
  int unsigned         delivered_beats;
  bit                  optional;
  bit                  dead;
  bit                  cut;

  int unsigned         beats_cap;

  // Drawn with $urandom like the AXI transactions: a weighted length class,
  // then a uniform length up to it and a uniform keep kind
  function bit draw();
    int unsigned roll;
    roll = $urandom_range(99);
    beats_cap = (roll < 20) ? 1 : (roll < 50) ? 4 : (roll < 80) ? 16 : max_beats;
    if (beats_cap > max_beats) beats_cap = max_beats;
    if (beats_cap == 0) return 1'b0;

    nbeats    = $urandom_range(beats_cap, 1);
    keep_kind = full_keep ? 2'd0 : 2'($urandom);
    fill();
    return 1'b1;
  endfunction

  function void fill();
    logic [63:0] mask;
    data.delete();
    keep.delete();
    for (int n = 0; n < int'(nbeats); n++) begin
      data.push_back(rand_beat());
      case (keep_kind)
        2'd0: mask = '1;
        2'd1: mask = (n == int'(nbeats) - 1) ? ({64{1'b1}} >> $urandom_range(63)) : '1;
        default: begin
          mask = chance(50) ? '1 : rand_mask64();
          if (mask == '0) mask[$urandom_range(63)] = 1'b1;
        end
      endcase
      keep.push_back(mask);
    end
  endfunction

  function longint unsigned kept_bytes();
    longint unsigned count = 0;
    foreach (keep[i]) count += popcount64(keep[i]);
    return count;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Frames in flight, one direction
// ----------------------------------------------------------------------------
class hsd_tb_st_model;
  int              dir;
  hsd_tb_st_frame  exp_q       [$];
  int unsigned     rx_pos;
  int unsigned     frames_done;
  int unsigned     aborts;
  int unsigned     lost;
  longint unsigned bytes;

  // Frames that ended short of their last beat, kept for the beat count
  // because a cut frame can still have beats taken from the fabric later
  hsd_tb_st_frame  gone_q      [$];

  function new(int dir);
    this.dir = dir;
  endfunction

  function void started(hsd_tb_st_frame f);
    exp_q.push_back(f);
  endfunction

  function bit beat_matches(hsd_tb_st_frame f, int unsigned n, logic [511:0] data,
                            logic [63:0] keep, logic last);
    if (n >= f.sent_beats) return 1'b0;
    return f.keep[n] == keep && last == (n == f.data.size() - 1) && byte_select(
        f.data[n], keep
    ) == byte_select(
        data, keep
    );
  endfunction

  function void received(logic [511:0] data, logic [63:0] keep, logic last);
    hsd_tb_st_frame f;
    int             found;

    // Abort beat
    if (last && keep == '0) begin
      if (exp_q.size() == 0 || rx_pos == 0) begin
        tb_check(0, $sformatf("dir %0d: abort beat outside a frame", dir));
        return;
      end
      if (!tb_passed(exp_q[0].cut))
        tb_report($sformatf(
                  "dir %0d: frame #%0d aborted after %0d beats with no link-down",
                  dir,
                  exp_q[0].serial,
                  rx_pos
                  ));
      if (!tb_passed(data == '0))
        tb_report($sformatf("dir %0d: abort beat carries data %h", dir, data[63:0]));
      exp_q[0].delivered_beats = rx_pos;
      gone_q.push_back(exp_q.pop_front());
      rx_pos = 0;
      aborts++;
      return;
    end

    // Start of a frame: earlier optional frames may have been lost
    if (rx_pos == 0) begin
      found = -1;
      foreach (exp_q[i]) begin
        if (beat_matches(exp_q[i], 0, data, keep, last)) begin
          found = i;
          break;
        end
        if (!exp_q[i].optional) break;
      end
      if (found < 0) begin
        tb_check(0, $sformatf(
                 "dir %0d: stream beat keep %h last %0b data %h starts no expected frame (%0d queued)",
                 dir,
                 keep,
                 last,
                 data[63:0],
                 exp_q.size()
                 ));
        return;
      end
      for (int i = 0; i < found; i++) begin
        lost++;
        gone_q.push_back(exp_q.pop_front());
      end
    end

    f = exp_q[0];
    if (!tb_passed(beat_matches(f, rx_pos, data, keep, last)))
      tb_report($sformatf(
                "dir %0d: frame #%0d beat %0d: got keep %h last %0b data %h, sent keep %h of %0d beats",
                dir,
                f.serial,
                rx_pos,
                keep,
                last,
                data[63:0],
                (rx_pos < f.keep.size()) ? f.keep[rx_pos] : 64'h0,
                f.data.size()
                ));
    bytes += popcount64(keep);
    rx_pos++;
    if (last) begin
      void'(exp_q.pop_front());
      rx_pos = 0;
      frames_done++;
    end
  endfunction

  function void mark_optional(bit dead);
    foreach (exp_q[i]) begin
      exp_q[i].optional = 1'b1;
      exp_q[i].cut = 1'b1;
      if (dead) exp_q[i].dead = 1'b1;
    end
  endfunction

  // A beat left on the receiving port at the clear is delivered later, so the
  // frame it starts stays expected although its sender was reset
  function void flush_dead(bit held, logic [576:0] held_beat);
    hsd_tb_st_frame keep_q     [$];
    int             open_frame;
    open_frame = (rx_pos > 0) ? 0 : -1;
    if (rx_pos == 0 && held) begin
      foreach (exp_q[i]) begin
        if (open_frame < 0 && beat_matches(
                exp_q[i], 0, held_beat[576:65], held_beat[64:1], held_beat[0]
            )) begin
          open_frame = i;
        end
      end
    end

    foreach (exp_q[i]) begin
      if (!exp_q[i].dead || i == open_frame) begin
        keep_q.push_back(exp_q[i]);
      end else begin
        lost++;
        gone_q.push_back(exp_q[i]);
      end
    end
    exp_q = keep_q;
  endfunction

  // The receiving fabric was reset and forgets a frame it had started
  function void receiver_reset();
    if (rx_pos > 0 && exp_q.size() > 0) begin
      exp_q[0].delivered_beats = rx_pos;
      gone_q.push_back(exp_q.pop_front());
      lost++;
    end
    rx_pos = 0;
  endfunction

  // Beats taken from the fabric and not delivered, counting those of frames
  // still queued as lost
  function longint unsigned undelivered_beats();
    longint unsigned count = 0;
    foreach (gone_q[i]) count += gone_q[i].sent_beats - gone_q[i].delivered_beats;
    foreach (exp_q[i]) count += exp_q[i].sent_beats - ((i == 0) ? rx_pos : 0);
    return count;
  endfunction

  function bit pending();
    foreach (exp_q[i]) if (!exp_q[i].optional) return 1'b1;
    return 1'b0;
  endfunction

  function void final_check();
    if (!tb_passed(rx_pos == 0))
      tb_report($sformatf("dir %0d: a frame was left open after %0d beats", dir, rx_pos));
    foreach (exp_q[i]) begin
      if (!tb_passed(exp_q[i].optional))
        tb_report($sformatf(
                  "dir %0d: frame #%0d of %0d beats never delivered",
                  dir,
                  exp_q[i].serial,
                  exp_q[i].data.size()
                  ));
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Stream agent: transmitter and receiver of one die
// ----------------------------------------------------------------------------
class hsd_tb_st_agent;
  virtual hsd_tb_st_if         vif;
  hsd_tb_cfg                   cfg;
  hsd_tb_die_state             st;
  hsd_tb_st_model              tx_model;
  hsd_tb_st_model              rx_model;
  int                          die;

  hsd_tb_st_frame              tx_q           [$];
  hsd_tb_st_frame              tx_cur;
  bit                          tx_valid;
  int unsigned                 serial;
  int unsigned                 frames_sent;
  longint unsigned             beats_sent;
  longint unsigned             beats_received;
  bit                          rx_held;
  logic                [576:0] rx_held_beat;

  // Frame whose first beat is presented in the first cycle the fabric may
  // use after reset
  hsd_tb_st_frame              first_frame;
  longint                      first_taken;

  function new(int die, virtual hsd_tb_st_if vif, hsd_tb_cfg cfg, hsd_tb_die_state st,
               hsd_tb_st_model tx_model, hsd_tb_st_model rx_model);
    this.die = die;
    this.vif = vif;
    this.cfg = cfg;
    this.st = st;
    this.tx_model = tx_model;
    this.rx_model = rx_model;
  endfunction

  function hsd_tb_st_frame make();
    hsd_tb_st_frame f;
    f = new();
    f.max_beats = cfg.st_max_beats;
    f.full_keep = cfg.st_full_keep;
    if (!f.draw()) tb_check(0, "stream frame has no legal length");
    return f;
  endfunction

  function void push(hsd_tb_st_frame f);
    f.serial = serial++;
    tx_q.push_back(f);
  endfunction

  function int unsigned queued();
    return tx_q.size() + (tx_cur != null);
  endfunction

  function void abandon();
    tx_q.delete();
    tx_cur   = null;
    tx_valid = 1'b0;
    rx_held  = 1'b0;
  endfunction

  function void observe();
    if (!tb_passed(!$isunknown({vif.tx_tready, vif.rx_tvalid})))
      tb_report($sformatf("die %0d: stream TREADY or TVALID unknown", die));
    if (vif.tx_tready) begin
      if (!tb_passed(st.link_up || st.near_change(LINK_TOLERANCE)))
        tb_report($sformatf("die %0d: stream TREADY high while the link is not up", die));
    end
    if (!st.ever_up) begin
      if (!tb_passed(!vif.rx_tvalid))
        tb_report($sformatf("die %0d: stream TVALID before the first link-up", die));
    end
    if (vif.tx_tvalid && vif.tx_tready) begin
      if (tx_cur.sent_beats == 0) begin
        if (first_taken < 0) first_taken = g_cycle;
        if (st.down_window) begin
          tx_cur.optional = 1'b1;
          tx_cur.cut = 1'b1;
        end
        tx_model.started(tx_cur);
      end
      tx_cur.sent_beats++;
      beats_sent++;
      tx_valid = 1'b0;
      if (tx_cur.sent_beats == tx_cur.data.size()) begin
        tx_cur = null;
        frames_sent++;
      end
    end
    // A beat stays unchanged until it is taken
    if (rx_held) begin
      if (!tb_passed(vif.rx_tvalid && {vif.rx_tdata, vif.rx_tkeep, vif.rx_tlast} == rx_held_beat))
        tb_report($sformatf("die %0d: stream beat changed or withdrawn before TREADY", die));
    end
    rx_held = vif.rx_tvalid && !vif.rx_tready;
    rx_held_beat = {vif.rx_tdata, vif.rx_tkeep, vif.rx_tlast};

    if (vif.rx_tvalid && vif.rx_tready) begin
      rx_model.received(vif.rx_tdata, vif.rx_tkeep, vif.rx_tlast);
      delivered();
      beats_received++;
    end
  endfunction

  function void drive();
    if (first_frame != null && st.offset() == st.first_offset) begin
      tx_cur = first_frame;
      tx_valid = 1'b1;
      first_frame = null;
    end
    if (tx_cur == null && tx_q.size() > 0) tx_cur = tx_q.pop_front();
    if (tx_cur != null && !tx_valid) tx_valid = !chance(cfg.st_pause_percent);
    vif.tx_tvalid_nxt = tx_valid;
    if (tx_valid) begin
      vif.tx_tdata_nxt = tx_cur.data[tx_cur.sent_beats];
      vif.tx_tkeep_nxt = tx_cur.keep[tx_cur.sent_beats];
      vif.tx_tlast_nxt = (tx_cur.sent_beats == tx_cur.data.size() - 1);
    end else begin
      vif.tx_tdata_nxt = rand_beat();
      vif.tx_tkeep_nxt = rand_mask64();
      vif.tx_tlast_nxt = 1'($urandom());
    end
    vif.rx_tready_nxt = chance(cfg.st_ready_pct);
  endfunction

  function void check_reset_outputs();
    if (!tb_passed(!vif.tx_tready && !vif.rx_tvalid))
      tb_report($sformatf("die %0d: stream port shows TREADY or TVALID in reset", die));
  endfunction

  function void step();
    if (st.quiet()) check_reset_outputs();
    if (st.rst_pre) observe();
    if (!st.rst_next) abandon();
    if (!st.may_present()) begin
      vif.tx_tvalid_nxt = !st.rst_last && !st.rst_next && chance(50);
      vif.tx_tdata_nxt  = rand_beat();
      vif.tx_tkeep_nxt  = rand_mask64();
      vif.tx_tlast_nxt  = chance(50);
      vif.rx_tready_nxt = chance(50);
    end else begin
      drive();
    end
    vif.drive_count++;
  endfunction
endclass
