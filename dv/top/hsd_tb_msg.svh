// ============================================================================
// hsd_tb_msg.svh : message model and agent
// ============================================================================

// Ingress queue entries per class, all returned as credits at link-up
localparam int unsigned MSG_INGRESS_CREDITS = 8;

class hsd_tb_msg_item;
  logic        [  1:0] cls;
  logic        [511:0] data;
  int unsigned         serial;
  longint              sent_cycle;
  bit                  optional;
  bit                  dead;
endclass

// ----------------------------------------------------------------------------
// Messages in flight, one direction
// ----------------------------------------------------------------------------
class hsd_tb_msg_model;
  int              dir;
  hsd_tb_msg_item  exp_q     [4] [$];
  int unsigned     delivered [4];
  int unsigned     lost;
  int unsigned     lost_class[4];
  longint unsigned bytes;

  function new(int dir);
    this.dir = dir;
  endfunction

  function void sent(hsd_tb_msg_item m);
    exp_q[m.cls].push_back(m);
  endfunction

  function void received(logic [1:0] cls, logic [511:0] data);
    int found = -1;
    for (int i = 0; i < exp_q[cls].size(); i++) begin
      if (exp_q[cls][i].data == data) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      tb_check(0, $sformatf(
               "dir %0d: class %0d message %h was never sent or was delivered before",
               dir,
               cls,
               data[63:0]
               ));
      return;
    end
    for (int i = 0; i < found; i++) begin
      if (!tb_passed(exp_q[cls][0].optional))
        tb_report(
            $sformatf(
            "dir %0d: class %0d message #%0d skipped by a later one", dir, cls, exp_q[cls][0].serial
            ));
      lost++;
      lost_class[cls]++;
      void'(exp_q[cls].pop_front());
    end
    void'(exp_q[cls].pop_front());
    delivered[cls]++;
    bytes += 64;
    hsd_tb_top_pkg::delivered();
  endfunction

  function void mark_optional(bit dead);
    for (int c = 0; c < 4; c++) begin
      for (int i = 0; i < exp_q[c].size(); i++) begin
        exp_q[c][i].optional = 1'b1;
        if (dead) exp_q[c][i].dead = 1'b1;
      end
    end
  endfunction

  function void flush_dead();
    hsd_tb_msg_item keep[$];
    for (int c = 0; c < 4; c++) begin
      keep.delete();
      for (int i = 0; i < exp_q[c].size(); i++) if (!exp_q[c][i].dead) keep.push_back(exp_q[c][i]);
      lost += exp_q[c].size() - keep.size();
      lost_class[c] += exp_q[c].size() - keep.size();
      exp_q[c] = keep;
    end
  endfunction

  function int unsigned matched();
    return delivered[0] + delivered[1] + delivered[2] + delivered[3];
  endfunction

  // Messages of a class taken from the fabric and not delivered, counting
  // those still queued as lost
  function int unsigned undelivered(int cls);
    return lost_class[cls] + exp_q[cls].size();
  endfunction

  function bit pending();
    for (int c = 0; c < 4; c++) begin
      for (int i = 0; i < exp_q[c].size(); i++) if (!exp_q[c][i].optional) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void final_check();
    for (int c = 0; c < 4; c++) begin
      for (int i = 0; i < exp_q[c].size(); i++) begin
        if (!tb_passed(exp_q[c][i].optional))
          tb_report($sformatf(
                    "dir %0d: class %0d message #%0d sent at cycle %0d never delivered",
                    dir,
                    c,
                    exp_q[c][i].serial,
                    exp_q[c][i].sent_cycle
                    ));
      end
    end
  endfunction
endclass

// ----------------------------------------------------------------------------
// Message agent: fabric sender and receiver of one die
// ----------------------------------------------------------------------------
class hsd_tb_msg_agent;
  virtual hsd_tb_msg_if vif;
  hsd_tb_cfg            cfg;
  hsd_tb_die_state      st;
  hsd_tb_msg_model      tx_model;
  hsd_tb_msg_model      rx_model;
  int                   die;

  // Sender
  hsd_tb_msg_item       tx_q           [4] [$];
  hsd_tb_msg_item       tx_cur;
  int unsigned          tx_credits     [4];
  int unsigned          tx_credit_peak [4];
  int unsigned          serial;
  int unsigned          sent;

  // Receiver: credits the adapter holds and returns still to give
  int unsigned          rx_granted     [4];
  longint               rx_return      [4] [$];
  int unsigned          rx_initial_left[4];
  bit                   blocked        [4];
  int unsigned          received_count [4];
  longint               last_rx_cycle  [4];

  // Transfers presented in the first cycle the fabric may use after reset.
  // The message is sent with no credit, and the credit pulse is counted by
  // the adapter only from edge R+2.
  bit                   first_armed;
  bit                   first_done;

  function new(int die, virtual hsd_tb_msg_if vif, hsd_tb_cfg cfg, hsd_tb_die_state st,
               hsd_tb_msg_model tx_model, hsd_tb_msg_model rx_model);
    this.die = die;
    this.vif = vif;
    this.cfg = cfg;
    this.st = st;
    this.tx_model = tx_model;
    this.rx_model = rx_model;
  endfunction

  function void push(logic [1:0] cls);
    hsd_tb_msg_item m;
    m = new();
    m.cls = cls;
    m.data = rand_beat();
    m.serial = serial++;
    tx_q[cls].push_back(m);
  endfunction

  function int unsigned queued();
    return tx_q[0].size() + tx_q[1].size() + tx_q[2].size() + tx_q[3].size() + (tx_cur != null);
  endfunction

  function void reset_state();
    for (int c = 0; c < 4; c++) begin
      tx_q[c].delete();
      tx_credits[c] = 0;
      rx_granted[c] = 0;
      rx_return[c].delete();
      rx_initial_left[c] = cfg.msg_rx_buffer;
      tx_credit_peak[c]  = 0;
    end
    tx_cur = null;
  endfunction

  function void observe();
    if (!tb_passed(!$isunknown({vif.tx_credit, vif.rx_valid})))
      tb_report($sformatf("die %0d: message credit or valid unknown", die));

    // Ingress credits, held off until the link is up
    for (int c = 0; c < 4; c++) begin
      if (vif.tx_credit[c]) begin
        if (!tb_passed(st.link_up || st.near_change(LINK_TOLERANCE)))
          tb_report($sformatf(
                    "die %0d: class %0d ingress credit returned while the link is not up", die, c));
        tx_credits[c]++;
        if (tx_credits[c] > tx_credit_peak[c]) tx_credit_peak[c] = tx_credits[c];
        if (!tb_passed(tx_credits[c] <= MSG_INGRESS_CREDITS))
          tb_report($sformatf(
                    "die %0d: class %0d holds %0d ingress credits, more than the %0d entries",
                    die,
                    c,
                    tx_credits[c],
                    MSG_INGRESS_CREDITS
                    ));
      end
    end

    // Message taken at this edge
    if (tx_cur != null) begin
      tx_cur.sent_cycle = g_cycle;
      if (st.down_window) tx_cur.optional = 1'b1;
      tx_model.sent(tx_cur);
      sent++;
      tx_cur = null;
    end

    // Delivery needs an egress credit
    if (!st.ever_up) begin
      if (!tb_passed(!vif.rx_valid))
        tb_report($sformatf("die %0d: message delivered before the first link-up", die));
    end
    if (vif.rx_valid) begin
      if (!tb_passed(rx_granted[vif.rx_class] > 0))
        tb_report($sformatf(
                  "die %0d: class %0d message delivered without an egress credit", die, vif.rx_class
                  ));
      if (rx_granted[vif.rx_class] > 0) rx_granted[vif.rx_class]--;
      rx_model.received(vif.rx_class, vif.rx_data);
      received_count[vif.rx_class]++;
      last_rx_cycle[vif.rx_class] = g_cycle;
      rx_return[vif.rx_class].push_back(g_cycle + $urandom_range(cfg.msg_return_delay));
    end
  endfunction

  function void drive();
    int         choices[$];
    int         cls;
    logic [3:0] credit;

    // Send one message of a class with credit
    for (int c = 0; c < 4; c++) if (tx_q[c].size() > 0 && tx_credits[c] > 0) choices.push_back(c);
    if (choices.size() > 0 && !chance(cfg.msg_gap_percent)) begin
      cls = choices[$urandom_range(choices.size()-1)];
      tx_cur = tx_q[cls].pop_front();
      tx_credits[cls]--;
    end
    vif.tx_valid_nxt = (tx_cur != null);
    if (tx_cur != null) begin
      vif.tx_class_nxt = tx_cur.cls;
      vif.tx_data_nxt  = tx_cur.data;
    end else if (first_armed && st.offset() == st.first_offset) begin
      vif.tx_valid_nxt = 1'b1;
      vif.tx_class_nxt = 2'($urandom());
      vif.tx_data_nxt  = rand_beat();
    end else begin
      vif.tx_class_nxt = 2'($urandom());
      vif.tx_data_nxt  = rand_beat();
    end

    // Egress credits: the initial grant from edge R+2, then one per message taken
    credit = '0;
    if (first_armed && st.offset() == st.first_offset) begin
      credit = 4'hF;
      if (st.offset() >= 1) for (int c = 0; c < 4; c++) rx_granted[c]++;
    end else
      for (int c = 0; c < 4; c++) begin
        if (rx_initial_left[c] > 0 && st.offset() >= 1 && st.offset() > st.first_offset) begin
          rx_initial_left[c]--;
          credit[c] = 1'b1;
        end else if (!blocked[c] && rx_return[c].size() > 0 && rx_return[c][0] <= g_cycle) begin
          void'(rx_return[c].pop_front());
          credit[c] = 1'b1;
        end
        if (credit[c]) rx_granted[c]++;
      end
    vif.rx_credit_nxt = credit;
    if (first_armed && st.offset() == st.first_offset) begin
      first_armed = 1'b0;
      first_done  = 1'b1;
    end
  endfunction

  function void check_reset_outputs();
    if (!tb_passed(vif.tx_credit == '0 && !vif.rx_valid))
      tb_report($sformatf("die %0d: message port returns credit or delivers in reset", die));
  endfunction

  function void step();
    if (st.quiet()) check_reset_outputs();
    if (st.rst_pre) observe();
    if (!st.rst_next) reset_state();
    if (!st.may_present()) begin
      vif.tx_valid_nxt  = !st.rst_last && !st.rst_next && chance(50);
      vif.tx_class_nxt  = 2'($urandom());
      vif.tx_data_nxt   = rand_beat();
      vif.rx_credit_nxt = (st.rst_last || st.rst_next) ? 4'h0 : 4'($urandom());
    end else begin
      drive();
    end
    vif.drive_count++;
  endfunction
endclass
