// ============================================================================
// tb_hsd_msg.sv : two message units joined by a chunk channel
// ============================================================================

module tb_hsd_msg;
  import hsd_pkg::*;

  localparam int unsigned NCLS = 4;
  localparam int unsigned NCRED = 5;
  localparam int unsigned IQ_DEPTH = 8;
  localparam int unsigned CHAN_DELAY = 12;
  localparam int unsigned RET_DELAY = 10;
  localparam longint unsigned WATCHDOG = 400_000;

  // ==========================================================================
  // Clock, reset and link state
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic rst_side_n  [2];
  logic link_up;
  logic link_active;
  logic link_clear;

  always #5 clk = !clk;

  // ==========================================================================
  // Two units
  // ==========================================================================

  logic                               msg_tx_valid   [2];
  logic       [  1:0]                 msg_tx_class   [2];
  logic       [511:0]                 msg_tx_data    [2];
  logic       [  3:0]                 msg_tx_credit  [2];
  logic                               msg_rx_valid   [2];
  logic       [  1:0]                 msg_rx_class   [2];
  logic       [511:0]                 msg_rx_data    [2];
  logic       [  3:0]                 msg_rx_credit  [2];
  logic                               st_tx_tvalid   [2];
  logic                               st_tx_tready   [2];
  logic       [511:0]                 st_tx_tdata    [2];
  logic       [ 63:0]                 st_tx_tkeep    [2];
  logic                               st_tx_tlast    [2];
  logic                               st_rx_tvalid   [2];
  logic                               st_rx_tready   [2];
  logic       [511:0]                 st_rx_tdata    [2];
  logic       [ 63:0]                 st_rx_tkeep    [2];
  logic                               st_rx_tlast    [2];
  logic       [  1:0]                 egr_valid      [2];
  logic       [  1:0]                 egr_more       [2];
  logic       [  1:0][           2:0] egr_count      [2];
  chunk_t     [  1:0]                 egr_slots      [2];
  logic       [  1:0]                 egr_take       [2];
  logic                               egr_short      [2];
  logic                               ing_valid      [2];
  chunk_tag_e                         ing_tag        [2];
  logic                               ing_short      [2];
  chunk_t                             ing_chunk      [2];
  logic       [  4:0]                 cred_req_valid [2];
  logic       [  4:0][CRED_REQ_W-1:0] cred_req_slots [2];
  logic       [  4:0]                 cred_gnt       [2];
  logic       [  4:0][CRED_RET_W-1:0] cred_ret       [2];
  logic       [  3:0]                 evt_msg_tx_disc[2];
  logic       [  3:0]                 evt_msg_rx_disc[2];
  logic                               evt_st_tx_disc [2];
  logic                               evt_st_rx_disc [2];

  for (genvar s = 0; s < 2; s++) begin : g_side
    hsd_msg u_dut (
        .i_clk                  (clk),
        .i_rst_n                (rst_side_n[s]),
        .i_msg_tx_valid         (msg_tx_valid[s]),
        .i_msg_tx_class         (msg_tx_class[s]),
        .i_msg_tx_data          (msg_tx_data[s]),
        .o_msg_tx_credit        (msg_tx_credit[s]),
        .o_msg_rx_valid         (msg_rx_valid[s]),
        .o_msg_rx_class         (msg_rx_class[s]),
        .o_msg_rx_data          (msg_rx_data[s]),
        .i_msg_rx_credit        (msg_rx_credit[s]),
        .i_st_tx_tvalid         (st_tx_tvalid[s]),
        .o_st_tx_tready         (st_tx_tready[s]),
        .i_st_tx_tdata          (st_tx_tdata[s]),
        .i_st_tx_tkeep          (st_tx_tkeep[s]),
        .i_st_tx_tlast          (st_tx_tlast[s]),
        .o_st_rx_tvalid         (st_rx_tvalid[s]),
        .i_st_rx_tready         (st_rx_tready[s]),
        .o_st_rx_tdata          (st_rx_tdata[s]),
        .o_st_rx_tkeep          (st_rx_tkeep[s]),
        .o_st_rx_tlast          (st_rx_tlast[s]),
        .i_link_up              (link_up),
        .i_link_active          (link_active),
        .i_link_clear           (link_clear),
        .o_egr_valid            (egr_valid[s]),
        .o_egr_more             (egr_more[s]),
        .o_egr_count            (egr_count[s]),
        .o_egr_slots            (egr_slots[s]),
        .i_egr_take             (egr_take[s]),
        .i_egr_short            (egr_short[s]),
        .i_ing_valid            (ing_valid[s]),
        .i_ing_tag              (ing_tag[s]),
        .i_ing_short            (ing_short[s]),
        .i_ing_chunk            (ing_chunk[s]),
        .o_cred_req_valid       (cred_req_valid[s]),
        .o_cred_req_slots       (cred_req_slots[s]),
        .i_cred_gnt             (cred_gnt[s]),
        .o_cred_ret             (cred_ret[s]),
        .o_evt_msg_tx_discard   (evt_msg_tx_disc[s]),
        .o_evt_msg_rx_discard   (evt_msg_rx_disc[s]),
        .o_evt_stream_tx_discard(evt_st_tx_disc[s]),
        .o_evt_stream_rx_discard(evt_st_rx_disc[s])
    );
  end

  // ==========================================================================
  // Test settings
  // ==========================================================================

  int unsigned     cycles = 20_000;
  int unsigned     msg_pct = 40;
  int unsigned     st_pct = 70;
  int unsigned     keep_pct = 20;
  int unsigned     max_frame = 40;
  int unsigned     take_pct = 80;
  int unsigned     rready_pct = 80;
  int unsigned     fab_credits = 6;
  int unsigned     block_class = 4;
  int unsigned     retrain_pct10 = 0;
  int unsigned     down_pct10 = 0;
  int unsigned     reset_pct10 = 0;
  bit              reset_one = 1'b0;
  bit              rate_msg = 1'b0;
  bit              rate_st = 1'b0;
  bit              expect_loss = 1'b0;
  int unsigned     nocredit_pct = 0;
  int unsigned     ret_max = 20;
  int unsigned     drain_cycles = 5000;
  bit              take_at_clear = 1'b0;
  bit              deliver_at_clear = 1'b0;
  bit              cover_places = 1'b0;
  bit              model_on;
  bit              msg_on;
  bit              st_on;

  bit              stop = 1'b0;
  int unsigned     max_latency = 0;
  int unsigned     sparse_class = 4;
  longint unsigned max_latency_seen = 0;
  int unsigned     errors = 0;
  int unsigned     checks = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Message: side, class, id and a hash fill
  typedef struct {
    logic [511:0]    data;
    int unsigned     epoch;
    longint unsigned sent;
  } exp_msg_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  keep;
    logic         last;
  } beat_t_;

  typedef struct {
    int unsigned id;
    int unsigned epoch;
    beat_t_      beats[$];
  } frame_t;

  exp_msg_t    exp_msg        [2] [NCLS] [$];
  frame_t      exp_frame      [2] [   $];
  int unsigned msg_id         [2] [NCLS];
  int unsigned frame_id       [2];
  int unsigned epoch = 0;
  bit          loss_ok = 1'b0;

  int unsigned msg_sent       [2];
  int unsigned msg_rcvd       [2];
  int unsigned msg_lost       [2];
  int unsigned beat_sent      [2];
  int unsigned beat_rcvd      [2];
  int unsigned beat_lost      [2];
  int unsigned frames_rcvd    [2];
  int unsigned aborts         [2];
  int unsigned disc_msg       [2];
  int unsigned disc_st        [2];
  int unsigned rcvd_by_class  [2] [NCLS];

  function automatic logic [511:0] make_msg(int unsigned side, int unsigned cls, int unsigned id);
    logic [511:0] d;
    for (int w = 0; w < 16; w++)
    d[32*w+:32] = (id * 32'h9E37_79B9) ^ (w * 32'h85EB_CA6B) ^ (cls << 28) ^ side;
    d[31:0]  = id;
    d[39:32] = 8'(cls);
    d[47:40] = 8'(side);
    return d;
  endfunction

  function automatic logic [511:0] make_beat(int unsigned side, int unsigned fid, int unsigned idx);
    logic [511:0] d;
    for (int w = 0; w < 16; w++)
    d[32*w+:32] = (fid * 32'h7FEB_352D) ^ (idx * 32'h846C_A68B) ^ (w << 24) ^ side;
    d[31:0]  = fid;
    d[47:32] = 16'(idx);
    d[55:48] = 8'(side);
    return d;
  endfunction

  // ==========================================================================
  // Loss accounting model
  // ==========================================================================

  // Every message and stream beat is followed from its acceptance to its
  // delivery. At a link clear each item that is not delivered gets the fate
  // that the counting rules give it, and the discard pulses must match.
  typedef enum int {
    IT_QUEUED,
    IT_GRANTED,
    IT_TAKEN,
    IT_REACHED,
    IT_DELIVERED
  } item_state_e;

  typedef enum int {
    FATE_NONE,
    FATE_TX,
    FATE_RX,
    FATE_UNACK
  } item_fate_e;

  typedef struct {
    item_state_e state;
    item_fate_e  fate;
    int unsigned side;
    int unsigned cls;
    bit          last_taken;
    bit          last_reached;
    bit          tlast;
  } item_t;

  // Places at a clear, for the coverage of the loss tests
  typedef enum int {
    PL_INGRESS,
    PL_GRANTED,
    PL_EGRESS_QUEUE,
    PL_PART_TAKEN,
    PL_IN_FLIGHT,
    PL_PART_RECEIVED,
    PL_RECEIVE_QUEUE,
    PL_COUNT
  } place_e;

  localparam int unsigned ST_CLS = NCLS;

  item_t           item           [longint unsigned];
  longint unsigned queued         [2]                [   NCRED] [$];
  int unsigned     exp_tx         [2]                [   NCRED];
  int unsigned     exp_rx         [2]                [   NCRED];
  int unsigned     got_tx         [2]                [   NCRED];
  int unsigned     got_rx         [2]                [   NCRED];
  int unsigned     unack          [2]                [   NCRED];
  int unsigned     no_credit      [2]                [    NCLS];
  int unsigned     place_seen     [2]                [PL_COUNT];
  int unsigned     clears = 0;
  bit              st_granted_any [2];
  bit              st_granted_last[2];
  bit              st_dropping    [2];
  longint unsigned on_port_key    [2];
  bit              on_port        [2];

  // Take parser of each egress port
  int unsigned     tk_rem         [2]                [       2];
  int unsigned     tk_pos         [2]                [       2];
  longint unsigned tk_key         [2]                [       2];

  function automatic longint unsigned msg_key(int unsigned side, int unsigned cls, int unsigned id);
    return (longint'(side) << 62) | (longint'(cls) << 32) | longint'(id);
  endfunction

  function automatic longint unsigned beat_key(int unsigned side, int unsigned fid,
                                               int unsigned idx);
    return (64'd1 << 63) | (longint'(side) << 62) | (longint'(fid) << 16) | longint'(idx & 16'hFFFF);
  endfunction

  function automatic longint unsigned slot_key(int unsigned p, logic [127:0] slot);
    if (p == 0) return msg_key(slot[47:40], slot[39:32], slot[31:0]);
    return beat_key(slot[55:48], slot[31:0], slot[47:32]);
  endfunction

  function automatic void model_accept(longint unsigned key, int unsigned side, int unsigned cls,
                                       bit tlast);
    item_t it;
    if (!model_on) return;
    it.state        = IT_QUEUED;
    it.fate         = FATE_NONE;
    it.side         = side;
    it.cls          = cls;
    it.last_taken   = 1'b0;
    it.last_reached = 1'b0;
    it.tlast        = tlast;
    item[key]       = it;
    queued[side][cls].push_back(key);
    if (cls == ST_CLS) st_drop_queued(side);
  endfunction

  // Beats of a frame cut by a clear are dropped by the sender up to its TLAST
  function automatic void st_drop_queued(int unsigned side);
    while (st_dropping[side] && queued[side][ST_CLS].size() != 0) begin
      longint unsigned key;
      key            = queued[side][ST_CLS].pop_front();
      item[key].fate = FATE_TX;
      exp_tx[side][ST_CLS]++;
      if (item[key].tlast) st_dropping[side] = 1'b0;
    end
  endfunction

  function automatic void model_grant(int unsigned side, int unsigned cls, int unsigned slots);
    int unsigned n;
    if (!model_on) return;
    n = (slots - 1) / 4;
    if (queued[side][cls].size() < n) begin
      fail(
          $sformatf(
          "side %0d class %0d granted %0d items, %0d queued", side, cls, n, queued[side][cls].size()
          ));
      return;
    end
    for (int i = 0; i < n; i++) begin
      longint unsigned key;
      key             = queued[side][cls].pop_front();
      item[key].state = IT_GRANTED;
      if (cls == ST_CLS) begin
        st_granted_any[side]  = 1'b1;
        st_granted_last[side] = item[key].tlast;
      end
    end
  endfunction

  // Slots of one taken chunk, in order, with the first and last slots of the
  // items found in it. A chunk of four slots starts and ends at most one.
  function automatic void model_take(
      int unsigned side, int unsigned p, chunk_t slots, int unsigned count, output bit has_first,
      output longint unsigned first_key, output bit has_last, output longint unsigned last_key);
    has_first = 1'b0;
    has_last  = 1'b0;
    first_key = 0;
    last_key  = 0;
    if (!model_on) return;
    for (int k = 0; k < count; k++) begin
      pkt_head_t head;
      head = pkt_head_t'(slots[k][PKT_FIELDS_LSB-1:0]);
      if (tk_rem[side][p] == 0) begin
        if (head.pkt_type == 4'd0)
          fail($sformatf("side %0d port %0d NOP slot inside a chunk", side, p));
        tk_rem[side][p] = head.data_slots;
        tk_pos[side][p] = 0;
      end else begin
        if (tk_pos[side][p] == 0) begin
          longint unsigned key;
          key = slot_key(p, slots[k]);
          tk_key[side][p] = key;
          if (!item.exists(key) || item[key].side != side) begin
            fail($sformatf("side %0d port %0d takes an unknown item", side, p));
          end else if (item[key].state != IT_GRANTED || item[key].fate != FATE_NONE) begin
            fail($sformatf(
                 "side %0d port %0d takes an item in state %s fate %s",
                 side,
                 p,
                 item[key].state.name(),
                 item[key].fate.name()
                 ));
          end else begin
            item[key].state = IT_TAKEN;
          end
          has_first = 1'b1;
          first_key = key;
        end
        if (tk_pos[side][p] == 3) begin
          if (item.exists(tk_key[side][p])) item[tk_key[side][p]].last_taken = 1'b1;
          has_last = 1'b1;
          last_key = tk_key[side][p];
        end
        tk_pos[side][p] = (tk_pos[side][p] + 1) % 4;
        tk_rem[side][p]--;
      end
    end
  endfunction

  function automatic void model_reach(bit has_first, longint unsigned first_key, bit has_last,
                                      longint unsigned last_key);
    if (!model_on) return;
    if (has_first && item.exists(first_key) && item[first_key].state == IT_TAKEN)
      item[first_key].state = IT_REACHED;
    if (has_last && item.exists(last_key)) item[last_key].last_reached = 1'b1;
  endfunction

  function automatic void model_deliver(longint unsigned key, string what);
    if (!model_on) return;
    if (!item.exists(key)) begin
      fail($sformatf("%s delivered that the model never accepted", what));
    end else begin
      if (item[key].fate != FATE_NONE)
        fail($sformatf("%s delivered after it was counted as %s", what, item[key].fate.name()));
      else if (item[key].state != IT_REACHED || !item[key].last_reached)
        fail($sformatf("%s delivered in state %s", what, item[key].state.name()));
      item[key].state = IT_DELIVERED;
    end
  endfunction

  // A clear removes what the sender holds from its grant on, and what the
  // receiver holds except a beat on the stream port
  function automatic void model_clear(int unsigned chunks_lost[2]);
    int unsigned places[2][PL_COUNT];
    int unsigned unack_now[2];
    if (!model_on) return;
    clears++;
    for (int k = 0; k < 2; k++) begin
      unack_now[k] = 0;
      for (int pl = 0; pl < PL_COUNT; pl++) places[k][pl] = 0;
    end
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < NCRED; c++) places[c==ST_CLS][PL_INGRESS] += queued[s][c].size();
    end
    foreach (item[key]) begin
      int unsigned s;
      int unsigned c;
      if (item[key].fate != FATE_NONE || item[key].state == IT_DELIVERED) continue;
      s = item[key].side;
      c = item[key].cls;
      unique case (item[key].state)
        IT_GRANTED: begin
          item[key].fate = FATE_TX;
          exp_tx[s][c]++;
          places[c==ST_CLS][PL_GRANTED]++;
        end
        IT_TAKEN: begin
          item[key].fate = FATE_UNACK;
          unack[s][c]++;
          unack_now[s]++;
          if (item[key].last_taken) places[c==ST_CLS][PL_IN_FLIGHT]++;
          else places[c==ST_CLS][PL_PART_TAKEN]++;
        end
        IT_REACHED: begin
          if (!(on_port[1-s] && on_port_key[1-s] == key)) begin
            item[key].fate = FATE_RX;
            exp_rx[1-s][c]++;
            if (item[key].last_reached) places[c==ST_CLS][PL_RECEIVE_QUEUE]++;
            else places[c==ST_CLS][PL_PART_RECEIVED]++;
          end
        end
        default: ;
      endcase
    end
    for (int s = 0; s < 2; s++) begin
      // A chunk of four slots holds the first slot of at most one item
      if (unack_now[s] > chunks_lost[s])
        fail($sformatf(
             "side %0d: %0d items taken and not received, only %0d chunks lost",
             s,
             unack_now[s],
             chunks_lost[s]
             ));
      if (st_granted_any[s] && !st_granted_last[s]) st_dropping[s] = 1'b1;
      st_granted_any[s] = 1'b0;
      st_drop_queued(s);
      for (int p = 0; p < 2; p++) begin
        tk_rem[s][p] = 0;
        tk_pos[s][p] = 0;
      end
    end
    for (int k = 0; k < PL_COUNT; k++) begin
      place_seen[0][k] += (places[0][k] != 0);
      place_seen[1][k] += (places[1][k] != 0);
    end
  endfunction

  // Items of the egress queues seen in the offered chunks at a clear
  function automatic void model_offered(int unsigned side);
    if (!model_on) return;
    for (int p = 0; p < 2; p++) begin
      int unsigned rem;
      int unsigned pos;
      rem = tk_rem[side][p];
      pos = tk_pos[side][p];
      if (!egr_valid[side][p]) continue;
      for (int k = 0; k < egr_count[side][p]; k++) begin
        if (rem == 0) begin
          pkt_head_t head;
          head = pkt_head_t'(egr_slots[side][p][k][PKT_FIELDS_LSB-1:0]);
          rem  = head.data_slots;
          pos  = 0;
        end else begin
          if (pos == 0) place_seen[p][PL_EGRESS_QUEUE]++;
          pos = (pos + 1) % 4;
          rem--;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Message fabric, transmit side
  // ==========================================================================

  int unsigned     fab_tx_cred[2] [NCLS];
  int unsigned     fab_tx_got [2] [NCLS];
  longint unsigned up_cycle   [2];
  bit              up_check   [2];

  task automatic drive_msg_tx(int unsigned s);
    msg_tx_valid[s] = 1'b0;
    for (int c = 0; c < NCLS; c++) begin
      if (msg_tx_credit[s][c]) begin
        if (!link_active)
          fail($sformatf("side %0d class %0d ingress credit while link not active", s, c));
        fab_tx_cred[s][c]++;
        fab_tx_got[s][c]++;
        if (fab_tx_cred[s][c] > IQ_DEPTH)
          fail($sformatf("side %0d class %0d holds more than %0d credits", s, c, IQ_DEPTH));
      end
    end
    if (!stop && (($urandom % 100) < msg_pct)) begin
      int unsigned c;
      int unsigned first;
      // Random class among those holding a credit
      bit have;
      first = $urandom % NCLS;
      c     = first;
      have  = 1'b0;
      for (int i = 0; i < NCLS; i++) begin
        // A sparse class sends one message in fifty of its turns
        if ((first + i) % NCLS == sparse_class && ($urandom % 50) != 0) continue;
        if (fab_tx_cred[s][(first+i)%NCLS] != 0) begin
          c    = (first + i) % NCLS;
          have = 1'b1;
          break;
        end
      end
      if (have) begin
        exp_msg_t e;
        fab_tx_cred[s][c]--;
        model_accept(msg_key(s, c, msg_id[s][c]), s, c, 1'b0);
        e.data  = make_msg(s, c, msg_id[s][c]++);
        e.epoch = epoch;
        e.sent  = cycle;
        exp_msg[1-s][c].push_back(e);
        msg_tx_valid[s] = 1'b1;
        msg_tx_class[s] = 2'(c);
        msg_tx_data[s]  = e.data;
        msg_sent[s]++;
      end else if (($urandom % 100) < nocredit_pct) begin
        // A message without a credit is dropped and counted by the sender
        c = $urandom % NCLS;
        if (fab_tx_cred[s][c] == 0) begin
          msg_tx_valid[s] = 1'b1;
          msg_tx_class[s] = 2'(c);
          msg_tx_data[s]  = make_msg(s, c, 32'hFFFF_0000 + no_credit[s][c]);
          no_credit[s][c]++;
          exp_tx[s][c]++;
        end
      end
    end
  endtask

  // ==========================================================================
  // Message fabric, receive side
  // ==========================================================================

  int unsigned     fab_rx_held     [2][NCLS];
  longint unsigned fab_ret_time    [2][NCLS] [$];
  bit              block_on = 1'b0;

  task automatic check_msg_rx(int unsigned s);
    msg_rx_credit[s] = '0;
    if (msg_rx_valid[s]) begin
      int unsigned c;
      bit found;
      c = msg_rx_class[s];
      if (fab_rx_held[s][c] == 0)
        fail($sformatf("side %0d class %0d delivered without a fabric credit", s, c));
      else fab_rx_held[s][c]--;
      fab_ret_time[s][c].push_back(cycle + 1 + ($urandom % ret_max));
      checks++;
      msg_rcvd[s]++;
      rcvd_by_class[s][c]++;
      model_deliver(msg_key(msg_rx_data[s][47:40], msg_rx_data[s][39:32], msg_rx_data[s][31:0]),
                    $sformatf("side %0d class %0d message id %0d", s, c, msg_rx_data[s][31:0]));
      if (msg_rx_data[s][39:32] != 8'(c))
        fail($sformatf(
             "side %0d message of class %0d delivered as class %0d", s, msg_rx_data[s][39:32], c));
      found = 1'b0;
      while (exp_msg[s][c].size() != 0) begin
        exp_msg_t e;
        e = exp_msg[s][c].pop_front();
        if (e.data == msg_rx_data[s]) begin
          found = 1'b1;
          if (cycle - e.sent > max_latency_seen) max_latency_seen = cycle - e.sent;
          if (max_latency != 0 && cycle - e.sent > max_latency) begin
            fail($sformatf(
                 "side %0d class %0d message id %0d took %0d cycles",
                 s,
                 c,
                 e.data[31:0],
                 cycle - e.sent
                 ));
          end
          break;
        end
        if (!loss_ok || e.epoch >= epoch) begin
          fail($sformatf(
               "side %0d class %0d expected message id %0d, got id %0d",
               s,
               c,
               e.data[31:0],
               msg_rx_data[s][31:0]
               ));
          found = 1'b1;
          break;
        end
        msg_lost[s]++;
      end
      if (!found)
        fail($sformatf("side %0d class %0d unexpected message id %0d", s, c, msg_rx_data[s][31:0]));
    end
    for (int c = 0; c < NCLS; c++) begin
      if (block_on && c == block_class) continue;
      if (fab_ret_time[s][c].size() != 0 && fab_ret_time[s][c][0] <= cycle) begin
        void'(fab_ret_time[s][c].pop_front());
        msg_rx_credit[s][c] = 1'b1;
        fab_rx_held[s][c]++;
      end
    end
  endtask

  // ==========================================================================
  // Stream source
  // ==========================================================================

  frame_t      cur_frame[2];
  int unsigned cur_len  [2];
  int unsigned cur_idx  [2];
  bit          in_frame [2];

  bit          st_fire  [2];

  task automatic drive_st_tx(int unsigned s, bit stop);
    // The beat seen accepted in the last cycle went at the edge since then
    if (st_fire[s]) begin
      beat_t_ b;
      b.data = st_tx_tdata[s];
      b.keep = st_tx_tkeep[s];
      b.last = st_tx_tlast[s];
      // The frame is expected from its first beat on, because an abort can
      // end it at the receiver before its source has finished it.
      if (exp_frame[1-s].size() != 0 && exp_frame[1-s][$].id == cur_frame[s].id) begin
        exp_frame[1-s][$].beats.push_back(b);
      end
      model_accept(beat_key(s, b.data[31:0], b.data[47:32]), s, ST_CLS, b.last);
      beat_sent[s]++;
      cur_idx[s]++;
      if (b.last) in_frame[s] = 1'b0;
      st_tx_tvalid[s] = 1'b0;
      st_fire[s]      = 1'b0;
    end
    pick_st_beat(s, stop);
    st_fire[s] = st_tx_tvalid[s] && st_tx_tready[s];
  endtask

  task automatic pick_st_beat(int unsigned s, bit stop);
    if (st_tx_tvalid[s]) return;
    if (stop && !in_frame[s]) return;
    if (($urandom % 100) >= st_pct) return;
    if (!in_frame[s]) begin
      in_frame[s]        = 1'b1;
      cur_frame[s].id    = frame_id[s]++;
      cur_frame[s].epoch = epoch;
      cur_frame[s].beats = {};
      cur_len[s]         = 1 + ($urandom % max_frame);
      cur_idx[s]         = 0;
      exp_frame[1-s].push_back(cur_frame[s]);
    end
    st_tx_tvalid[s] = 1'b1;
    st_tx_tdata[s]  = make_beat(s, cur_frame[s].id, cur_idx[s]);
    st_tx_tlast[s]  = (cur_idx[s] + 1 == cur_len[s]);
    st_tx_tkeep[s]  = '1;
    if (($urandom % 100) < keep_pct) begin
      st_tx_tkeep[s] = {$urandom, $urandom};
      if (st_tx_tkeep[s] == '0) st_tx_tkeep[s] = 64'h1;
    end
  endtask

  // ==========================================================================
  // Stream sink
  // ==========================================================================

  beat_t_      rx_beats     [2] [$];
  int unsigned st_epoch_seen[2];

  function automatic void end_rx_frame(int unsigned s);
    bit          abort;
    int unsigned fid;
    abort = rx_beats[s][$].keep == '0;
    fid   = rx_beats[s][0].data[31:0];
    if (abort && !loss_ok) fail($sformatf("side %0d abort beat without a link clear", s));
    if (abort) aborts[s]++;
    frames_rcvd[s]++;
    checks++;
    while (exp_frame[s].size() != 0 && exp_frame[s][0].id != fid) begin
      if (!loss_ok || exp_frame[s][0].epoch >= epoch) begin
        fail($sformatf("side %0d expected frame %0d, got frame %0d", s, exp_frame[s][0].id, fid));
        break;
      end
      beat_lost[s] += exp_frame[s][0].beats.size();
      void'(exp_frame[s].pop_front());
    end
    if (exp_frame[s].size() == 0 || exp_frame[s][0].id != fid) begin
      fail($sformatf("side %0d unexpected frame %0d", s, fid));
    end else begin
      frame_t f;
      int unsigned n;
      f = exp_frame[s].pop_front();
      n = abort ? rx_beats[s].size() - 1 : rx_beats[s].size();
      if (!abort && n != f.beats.size()) begin
        fail($sformatf("side %0d frame %0d has %0d beats, expected %0d", s, fid, n, f.beats.size()
             ));
      end
      if (abort && n > f.beats.size())
        fail($sformatf("side %0d aborted frame %0d too long", s, fid));
      for (int i = 0; i < n && i < f.beats.size(); i++) begin
        if (rx_beats[s][i].data != f.beats[i].data || rx_beats[s][i].keep != f.beats[i].keep ||
            rx_beats[s][i].last != f.beats[i].last) begin
          fail($sformatf(
               "side %0d frame %0d beat %0d differs (keep %h, expected %h)",
               s,
               fid,
               i,
               rx_beats[s][i].keep,
               f.beats[i].keep
               ));
          break;
        end
      end
      if (abort) beat_lost[s] += f.beats.size() - n;
    end
    rx_beats[s] = {};
  endfunction

  task automatic check_st_rx(int unsigned s);
    st_rx_tready[s] = (($urandom % 100) < rready_pct);
    if (st_rx_tvalid[s] && st_rx_tready[s]) begin
      beat_t_ b;
      b.data = st_rx_tdata[s];
      b.keep = st_rx_tkeep[s];
      b.last = st_rx_tlast[s];
      rx_beats[s].push_back(b);
      beat_rcvd[s]++;
      if (b.keep != '0)
        model_deliver(beat_key(b.data[55:48], b.data[31:0], b.data[47:32]), $sformatf(
                      "side %0d frame %0d beat %0d", s, b.data[31:0], b.data[47:32]));
      if (b.last) end_rx_frame(s);
    end
    // A beat on the port at a clear stays there until taken
    on_port[s] = link_clear && st_rx_tvalid[s] && !st_rx_tready[s] && (st_rx_tkeep[s] != '0);
    if (on_port[s])
      on_port_key[s] = beat_key(st_rx_tdata[s][55:48], st_rx_tdata[s][31:0], st_rx_tdata[s][47:32]);
  endtask

  // ==========================================================================
  // Chunk channel and credit stand-in
  // ==========================================================================

  typedef struct {
    longint unsigned time_;
    chunk_tag_e      tag;
    logic            short_;
    chunk_t          slots;
    bit              has_first;
    longint unsigned first_key;
    bit              has_last;
    longint unsigned last_key;
  } wire_chunk_t;

  wire_chunk_t chan[2][$];
  int unsigned cred_pool[NCRED];
  int unsigned cred_avail[2][NCRED];
  int unsigned ret_q[2][$];
  longint unsigned ret_t[2][$];
  int unsigned ret_c[2][$];

  function automatic void credits_load();
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < NCRED; c++) cred_avail[s][c] = cred_pool[c];
    end
  endfunction

  function automatic void credits_reset();
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < NCRED; c++) cred_avail[s][c] = 0;
      ret_q[s] = {};
      ret_t[s] = {};
      ret_c[s] = {};
      chan[s]  = {};
    end
  endfunction

  task automatic drive_channel(int unsigned s);
    int unsigned r;
    r = 1 - s;

    // Take a chunk from one of the two ports in turn
    egr_take[s] = '0;
    egr_short[s] = ((cycle % 4) == 3);
    if (link_clear && take_at_clear) begin
      // A chunk taken in the clear cycle is lost with the transmitter state
      for (int p = 0; p < 2; p++) begin
        if (egr_valid[s][p] && egr_take[s] == '0) egr_take[s][p] = 1'b1;
      end
    end else if (link_active && (($urandom % 100) < take_pct)) begin
      int unsigned first;
      first = $urandom % 2;
      for (int i = 0; i < 2; i++) begin
        int unsigned p;
        p = (first + i) % 2;
        if (egr_valid[s][p]) begin
          wire_chunk_t w;
          egr_take[s][p] = 1'b1;
          w.time_  = cycle + CHAN_DELAY;
          w.tag    = (p == 0) ? TAG_MSG : TAG_STREAM;
          w.short_ = egr_short[s];
          w.slots  = egr_slots[s][p];
          model_take(s, p, w.slots,
                     (w.short_ && egr_count[s][p] == 3'd4) ? 3 : int'(egr_count[s][p]), w.has_first,
                     w.first_key, w.has_last, w.last_key);
          // Slot 3 of a short chunk belongs to the flit trailer
          if (w.short_) w.slots[3] = {$urandom, $urandom, $urandom, $urandom};
          chan[s].push_back(w);
          break;
        end
      end
    end

    // Deliver in order to the partner
    ing_valid[r] = 1'b0;
    ing_tag[r]   = TAG_NONE;
    ing_short[r] = 1'b0;
    ing_chunk[r] = {$urandom, $urandom, $urandom, $urandom};
    if (chan[s].size() != 0 && chan[s][0].time_ <= cycle) begin
      wire_chunk_t w;
      w = chan[s].pop_front();
      ing_valid[r] = 1'b1;
      ing_tag[r] = w.tag;
      ing_short[r] = w.short_;
      ing_chunk[r] = w.slots;
      model_reach(w.has_first, w.first_key, w.has_last, w.last_key);
    end

    // Grants and returns in a clear cycle are lost with the link state
    cred_gnt[s] = '0;
    if (link_clear) return;

    // Grants for side s from its own count of the partner's space
    for (int c = 0; c < NCRED; c++) begin
      if (cred_req_valid[s][c]) begin
        int unsigned n;
        n = cred_req_slots[s][c];
        if (c < NCLS && (n < 5 || n > 17 || (n - 1) % 4 != 0))
          fail($sformatf("side %0d class %0d requests %0d slots", s, c, n));
        if (c == NCLS && (n < 5 || n > 65 || (n - 1) % 4 != 0))
          fail($sformatf("side %0d stream requests %0d slots", s, n));
        if (n <= cred_avail[s][c] && ($urandom % 4) != 0) begin
          cred_gnt[s][c] = 1'b1;
          cred_avail[s][c] -= n;
          model_grant(s, c, n);
        end
      end
    end

    // Returns of the partner reach side s later
    for (int c = 0; c < NCRED; c++) begin
      if (cred_ret[r][c] != 0) begin
        ret_q[s].push_back(cred_ret[r][c]);
        ret_t[s].push_back(cycle + RET_DELAY);
        ret_c[s].push_back(c);
      end
    end
    while (ret_t[s].size() != 0 && ret_t[s][0] <= cycle) begin
      cred_avail[s][ret_c[s][0]] += ret_q[s][0];
      if (cred_avail[s][ret_c[s][0]] > cred_pool[ret_c[s][0]])
        fail($sformatf("side %0d class %0d credits above the pool", s, ret_c[s][0]));
      void'(ret_q[s].pop_front());
      void'(ret_t[s].pop_front());
      void'(ret_c[s].pop_front());
    end
  endtask

  // ==========================================================================
  // Reset behaviour
  // ==========================================================================

  task automatic check_reset_quiet(int unsigned s);
    if (st_tx_tready[s] !== 1'b0) fail($sformatf("side %0d TREADY high in reset", s));
    if (st_rx_tvalid[s] !== 1'b0) fail($sformatf("side %0d TVALID high in reset", s));
    if (msg_rx_valid[s] !== 1'b0) fail($sformatf("side %0d message valid in reset", s));
    if (msg_tx_credit[s] !== 4'd0) fail($sformatf("side %0d credit returned in reset", s));
    checks++;
  endtask

  // Reset of one die: its fabric and stream source start again, and what
  // the partner still holds for it may arrive after the next link-up
  function automatic void model_reset_side(int unsigned s);
    for (int c = 0; c < NCLS; c++) begin
      fab_tx_cred[s][c]  = 0;
      fab_rx_held[s][c]  = 0;
      fab_ret_time[s][c] = {};
      for (int i = 0; i < fab_credits; i++) fab_ret_time[s][c].push_back(0);
    end
    rx_beats[s]     = {};
    in_frame[s]     = 1'b0;
    st_fire[s]      = 1'b0;
    st_tx_tvalid[s] = 1'b0;
    msg_tx_valid[s] = 1'b0;
    up_check[s]     = 1'b1;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < NCLS; c++) begin
        exp_msg[s][c]      = {};
        fab_tx_cred[s][c]  = 0;
        fab_rx_held[s][c]  = 0;
        fab_ret_time[s][c] = {};
        for (int i = 0; i < fab_credits; i++) fab_ret_time[s][c].push_back(0);
      end
      exp_frame[s]    = {};
      up_check[s]     = 1'b1;
      rx_beats[s]     = {};
      in_frame[s]     = 1'b0;
      st_fire[s]      = 1'b0;
      st_tx_tvalid[s] = 1'b0;
      msg_tx_valid[s] = 1'b0;
    end
    credits_reset();
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================

  typedef enum int {
    PH_RUN,
    PH_RETRAIN,
    PH_DOWN,
    PH_RESET
  } phase_e;

  phase_e          phase = PH_RESET;
  int unsigned     phase_left = 20;
  bit              initial_credits = 1'b1;
  int unsigned     blocked_during         [2];
  int unsigned     others_during          [2];
  longint unsigned rate_start = 0;
  int unsigned     rate_msgs = 0;
  int unsigned     rate_beats = 0;
  int unsigned     chunks_lost            [2];

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("msg_pct=%d", msg_pct));
    void'($value$plusargs("st_pct=%d", st_pct));
    void'($value$plusargs("keep_pct=%d", keep_pct));
    void'($value$plusargs("max_frame=%d", max_frame));
    void'($value$plusargs("take_pct=%d", take_pct));
    void'($value$plusargs("rready_pct=%d", rready_pct));
    void'($value$plusargs("block_class=%d", block_class));
    void'($value$plusargs("fab_credits=%d", fab_credits));
    void'($value$plusargs("max_latency=%d", max_latency));
    void'($value$plusargs("sparse_class=%d", sparse_class));
    void'($value$plusargs("retrain_pct10=%d", retrain_pct10));
    void'($value$plusargs("down_pct10=%d", down_pct10));
    void'($value$plusargs("reset_pct10=%d", reset_pct10));
    rate_msg    = $test$plusargs("rate_msg");
    rate_st     = $test$plusargs("rate_st");
    reset_one   = $test$plusargs("reset_one");
    expect_loss = $test$plusargs("expect_loss");
    void'($value$plusargs("nocredit_pct=%d", nocredit_pct));
    void'($value$plusargs("ret_max=%d", ret_max));
    void'($value$plusargs("drain_cycles=%d", drain_cycles));
    take_at_clear    = $test$plusargs("take_at_clear");
    deliver_at_clear = $test$plusargs("deliver_at_clear");
    cover_places     = $test$plusargs("cover_places");
    // A reset loses the discard backlog of its side, so exact counts are
    // checked only in runs without one
    model_on         = (reset_pct10 == 0);
    msg_on           = (msg_pct != 0);
    st_on            = (st_pct != 0);
    loss_ok          = (down_pct10 != 0) || (reset_pct10 != 0);

    cred_pool        = '{POOL_MSG, POOL_MSG, POOL_MSG, POOL_MSG, POOL_STREAM};
    for (int s = 0; s < 2; s++) begin
      msg_rx_credit[s] = '0;
      st_rx_tready[s]  = 1'b0;
      egr_take[s]      = '0;
      egr_short[s]     = 1'b0;
      ing_valid[s]     = 1'b0;
      ing_tag[s]       = TAG_NONE;
      ing_short[s]     = 1'b0;
      ing_chunk[s]     = '0;
      cred_gnt[s]      = '0;
      msg_tx_class[s]  = '0;
      msg_tx_data[s]   = '0;
      st_tx_tdata[s]   = '0;
      st_tx_tkeep[s]   = '0;
      st_tx_tlast[s]   = 1'b0;
      for (int c = 0; c < NCLS; c++) msg_id[s][c] = 0;
      frame_id[s] = 0;
      for (int c = 0; c < NCRED; c++) begin
        exp_tx[s][c] = 0;
        exp_rx[s][c] = 0;
        got_tx[s][c] = 0;
        got_rx[s][c] = 0;
        unack[s][c]  = 0;
      end
      for (int c = 0; c < NCLS; c++) no_credit[s][c] = 0;
      for (int k = 0; k < PL_COUNT; k++) place_seen[s][k] = 0;
      st_granted_any[s] = 1'b0;
      st_dropping[s]    = 1'b0;
      on_port[s]        = 1'b0;
    end
    model_reset();
    rst_n       = 1'b0;
    rst_side_n  = '{1'b0, 1'b0};
    link_up     = 1'b0;
    link_active = 1'b0;
    link_clear  = 1'b0;
  end

  always @(posedge clk) begin
    #1;
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);

    // Link and reset sequencing
    link_clear = 1'b0;
    if (phase_left != 0) phase_left--;
    unique case (phase)
      PH_RESET: begin
        if (cycle > 1) begin
          for (int s = 0; s < 2; s++) if (!rst_side_n[s]) check_reset_quiet(s);
        end
        if (phase_left == 0) begin
          rst_n      = 1'b1;
          rst_side_n = '{1'b1, 1'b1};
          phase      = PH_DOWN;
          phase_left = 40;
        end
      end
      PH_DOWN: begin
        link_up     = 1'b0;
        link_active = 1'b0;
        if (phase_left == 0) begin
          link_up     = 1'b1;
          link_active = 1'b1;
          phase       = PH_RUN;
          credits_load();
          // A fabric fresh from reset gets all its credits in 8 cycles
          for (int s = 0; s < 2; s++) begin
            if (up_check[s]) begin
              up_cycle[s] = cycle;
              for (int c = 0; c < NCLS; c++) fab_tx_got[s][c] = 0;
            end
          end
        end
      end
      PH_RETRAIN: begin
        if (phase_left == 0) begin
          link_active = 1'b1;
          phase       = PH_RUN;
        end
      end
      PH_RUN: begin
        if (!stop && (($urandom % 10000) < retrain_pct10)) begin
          link_active = 1'b0;
          phase       = PH_RETRAIN;
          phase_left  = 50 + ($urandom % 300);
        end else if (!stop && (($urandom % 10000) < down_pct10)) begin
          link_up     = 1'b0;
          link_active = 1'b0;
          link_clear  = 1'b1;
          epoch++;
          phase      = PH_DOWN;
          phase_left = 30 + ($urandom % 200);
        end else if (!stop && (($urandom % 10000) < reset_pct10)) begin
          link_up     = 1'b0;
          link_active = 1'b0;
          epoch++;
          if (reset_one) begin
            int unsigned r;
            // The partner sees the reset as a link-down
            r             = $urandom % 2;
            rst_side_n[r] = 1'b0;
            link_clear    = 1'b1;
            model_reset_side(r);
          end else begin
            rst_n      = 1'b0;
            rst_side_n = '{1'b0, 1'b0};
            model_reset();
          end
          phase      = PH_RESET;
          phase_left = 20;
        end
      end
      default: ;
    endcase
    if (link_clear && !deliver_at_clear) begin
      for (int s = 0; s < 2; s++) chunks_lost[s] = chan[s].size();
      credits_reset();
    end
    #1;

    // The first cycle after a reset already offers a beat
    for (int s = 0; s < 2; s++) begin
      if (rst_side_n[s]) begin
        drive_msg_tx(s);
        drive_st_tx(s, stop);
        check_msg_rx(s);
        check_st_rx(s);
        for (int c = 0; c < NCLS; c++) begin
          got_tx[s][c] += evt_msg_tx_disc[s][c];
          got_rx[s][c] += evt_msg_rx_disc[s][c];
          disc_msg[s] += evt_msg_tx_disc[s][c] + evt_msg_rx_disc[s][c];
        end
        got_tx[s][ST_CLS] += evt_st_tx_disc[s];
        got_rx[s][ST_CLS] += evt_st_rx_disc[s];
        disc_st[s] += evt_st_tx_disc[s] + evt_st_rx_disc[s];
        if (st_tx_tready[s] && !link_active)
          fail($sformatf("side %0d TREADY high while the link is not active", s));
      end else begin
        msg_tx_valid[s]  = 1'b0;
        st_tx_tvalid[s]  = 1'b0;
        st_fire[s]       = 1'b0;
        msg_rx_credit[s] = '0;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (rst_side_n[0] && rst_side_n[1]) begin
        drive_channel(s);
      end else begin
        egr_take[s]  = '0;
        ing_valid[s] = 1'b0;
        cred_gnt[s]  = '0;
      end
    end

    // Loss accounting of a clear, after the transfers of its cycle
    if (link_clear) begin
      if (deliver_at_clear) begin
        for (int s = 0; s < 2; s++) chunks_lost[s] = chan[s].size();
        credits_reset();
      end
      for (int s = 0; s < 2; s++) if (rst_side_n[0] && rst_side_n[1]) model_offered(s);
      model_clear(chunks_lost);
    end

    for (int s = 0; s < 2; s++) begin
      // A retrain inside the window stops the credits, so that run is skipped
      if (up_check[s] && cycle == up_cycle[s] + IQ_DEPTH) begin
        up_check[s] = 1'b0;
        if (phase == PH_RUN) checks++;
        if (phase == PH_RUN)
          for (int c = 0; c < NCLS; c++) begin
            if (fab_tx_got[s][c] < IQ_DEPTH)
              fail($sformatf(
                   "side %0d class %0d got %0d credits in the first %0d active cycles",
                   s,
                   c,
                   fab_tx_got[s][c],
                   IQ_DEPTH
                   ));
          end
      end
    end

    // Blocked class: the receiving fabric of side 1 holds its credits
    if (block_class < NCLS) begin
      block_on = (cycle > cycles / 4) && (cycle < cycles / 2);
      if (block_on) begin
        for (int s = 0; s < 2; s++) begin
          for (int c = 0; c < NCLS; c++) begin
            if (msg_rx_valid[s] && msg_rx_class[s] == 2'(c)) begin
              if (c == block_class) blocked_during[s]++;
              else others_during[s]++;
            end
          end
        end
      end
    end

    // Rate window in the middle of the run
    if (cycle == cycles / 4) begin
      rate_start = cycle;
      rate_msgs  = msg_rcvd[0] + msg_rcvd[1];
      rate_beats = beat_rcvd[0] + beat_rcvd[1];
    end
    if (cycle == (3 * cycles) / 4 && (rate_msg || rate_st)) begin
      real m;
      real b;
      m = real'(msg_rcvd[0] + msg_rcvd[1] - rate_msgs) / real'(2 * (cycle - rate_start));
      b = real'(beat_rcvd[0] + beat_rcvd[1] - rate_beats) / real'(2 * (cycle - rate_start));
      $display("rate: %0.3f messages and %0.3f stream beats per cycle per direction", m, b);
      checks++;
      if (rate_msg && m < 0.75) fail($sformatf("message rate %0.3f below 0.75 per cycle", m));
      if (rate_st && b < 0.85) fail($sformatf("stream rate %0.3f below 0.85 beats per cycle", b));
    end

    if (cycle == cycles) stop = 1'b1;
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  function automatic bit quiet();
    for (int s = 0; s < 2; s++) begin
      if (in_frame[s] || st_tx_tvalid[s]) return 1'b0;
      if (egr_valid[s] != '0 || chan[s].size() != 0 || ret_t[s].size() != 0) return 1'b0;
      for (int c = 0; c < NCRED; c++) if (cred_avail[s][c] != cred_pool[c]) return 1'b0;
      for (int c = 0; c < NCLS; c++) if (fab_tx_cred[s][c] != IQ_DEPTH) return 1'b0;
      if (st_rx_tvalid[s] || msg_rx_valid[s]) return 1'b0;
      if (evt_msg_tx_disc[s] != '0 || evt_msg_rx_disc[s] != '0) return 1'b0;
      if (evt_st_tx_disc[s] || evt_st_rx_disc[s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every undelivered item has exactly one fate, and the pulses of each
  // counter match the fates the model gave
  task automatic check_loss_counts();
    int unsigned lost[2][NCRED];
    int unsigned left = 0;
    for (int s = 0; s < 2; s++) for (int c = 0; c < NCRED; c++) lost[s][c] = no_credit_of(s, c);
    foreach (item[key]) begin
      if (item[key].fate != FATE_NONE) begin
        lost[item[key].side][item[key].cls]++;
      end else if (item[key].state != IT_DELIVERED) begin
        left++;
        if (left <= 5)
          fail($sformatf(
               "side %0d class %0d item %h neither delivered nor counted (state %s)",
               item[key].side,
               item[key].cls,
               key,
               item[key].state.name()
               ));
      end
    end
    for (int s = 0; s < 2; s++) begin
      int unsigned msgs_lost;
      msgs_lost = 0;
      for (int c = 0; c < NCRED; c++) begin
        string name;
        name = (c == ST_CLS) ? "stream" : $sformatf("class %0d", c);
        checks++;
        if (got_tx[s][c] != exp_tx[s][c])
          fail($sformatf(
               "side %0d %s: %0d transmit discards counted, model %0d",
               s,
               name,
               got_tx[s][c],
               exp_tx[s][c]
               ));
        if (got_rx[s][c] != exp_rx[s][c])
          fail($sformatf(
               "side %0d %s: %0d receive discards counted, model %0d",
               s,
               name,
               got_rx[s][c],
               exp_rx[s][c]
               ));
        if (lost[s][c] != exp_tx[s][c] + exp_rx[1-s][c] + unack[s][c])
          fail($sformatf(
               "side %0d %s: %0d lost, counted %0d + %0d, in flight %0d",
               s,
               name,
               lost[s][c],
               exp_tx[s][c],
               exp_rx[1-s][c],
               unack[s][c]
               ));
        $display("loss side %0d to %0d %s: lost %0d = transmit %0d + receive %0d + in flight %0d",
                 s, 1 - s, name, lost[s][c], got_tx[s][c], got_rx[1-s][c], unack[s][c]);
        if (c < NCLS) msgs_lost += lost[s][c] - no_credit[s][c];
      end
      // The delivery scoreboard finds the same messages missing
      if (msgs_lost != msg_lost[1-s])
        fail($sformatf(
             "side %0d: model lost %0d messages, scoreboard %0d", s, msgs_lost, msg_lost[1-s]));
    end
    if (cover_places) begin
      string kind[2] = '{"message", "stream"};
      for (int k = 0; k < 2; k++) begin
        if ((k == 0 && !msg_on) || (k == 1 && !st_on)) continue;
        for (int pl = 0; pl < PL_COUNT; pl++) begin
          place_e place;
          place = place_e'(pl);
          checks++;
          $display("%s items at a clear in place %s: seen %0d times", kind[k], place.name(),
                   place_seen[k][pl]);
          if (place_seen[k][pl] == 0)
            fail($sformatf("no clear found a %s item in place %s", kind[k], place.name()));
        end
      end
    end
  endtask

  function automatic int unsigned no_credit_of(int unsigned s, int unsigned c);
    return (c < NCLS) ? no_credit[s][c] : 0;
  endfunction

  initial begin
    wait (stop);
    repeat (drain_cycles) begin
      @(posedge clk);
      if (phase == PH_RUN && quiet()) break;
    end
    #2;
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < NCLS; c++) begin
        while (exp_msg[s][c].size() != 0) begin
          if (loss_ok && exp_msg[s][c][0].epoch < epoch) begin
            msg_lost[s]++;
            void'(exp_msg[s][c].pop_front());
          end else begin
            fail($sformatf(
                 "side %0d class %0d message id %0d never delivered",
                 s,
                 c,
                 exp_msg[s][c][0].data[31:0]
                 ));
            break;
          end
        end
        if (fab_tx_cred[s][c] != IQ_DEPTH)
          fail($sformatf(
               "side %0d class %0d fabric holds %0d of %0d ingress credits",
               s,
               c,
               fab_tx_cred[s][c],
               IQ_DEPTH
               ));
      end
      while (exp_frame[s].size() != 0) begin
        if (loss_ok && exp_frame[s][0].epoch < epoch) begin
          beat_lost[s] += exp_frame[s][0].beats.size();
          void'(exp_frame[s].pop_front());
        end else begin
          fail($sformatf("side %0d frame %0d never delivered", s, exp_frame[s][0].id));
          break;
        end
      end
      if (rx_beats[s].size() != 0) fail($sformatf("side %0d frame left open at the end", s));
      for (int c = 0; c < NCRED; c++) begin
        if (cred_avail[s][c] != cred_pool[c])
          fail($sformatf(
               "side %0d class %0d credits %0d, pool %0d: not conserved",
               s,
               c,
               cred_avail[s][c],
               cred_pool[c]
               ));
      end
      checks++;
      // Discarded items were really lost
      if (disc_msg[s] > msg_lost[1-s] + msg_lost[s])
        fail($sformatf(
             "side %0d counted %0d message discards, only %0d lost",
             s,
             disc_msg[s],
             msg_lost[0] + msg_lost[1]
             ));
      if (disc_st[s] > beat_lost[1-s] + beat_lost[s])
        fail($sformatf(
             "side %0d counted %0d beat discards, only %0d lost",
             s,
             disc_st[s],
             beat_lost[0] + beat_lost[1]
             ));
      $display(
          "side %0d: messages sent %0d received %0d lost %0d; beats sent %0d received %0d lost %0d; frames %0d aborts %0d; discards %0d %0d",
          s, msg_sent[1-s], msg_rcvd[s], msg_lost[s], beat_sent[1-s], beat_rcvd[s], beat_lost[s],
          frames_rcvd[s], aborts[s], disc_msg[s], disc_st[s]);
    end
    if (block_class < NCLS) begin
      for (int s = 0; s < 2; s++) begin
        $display("side %0d while class %0d was blocked: %0d of its messages, %0d of other classes",
                 s, block_class, blocked_during[s], others_during[s]);
        if (others_during[s] < 200)
          fail($sformatf("side %0d other classes stalled behind blocked class %0d", s, block_class
               ));
        if (blocked_during[s] > fab_credits + 1)
          fail($sformatf("side %0d blocked class delivered %0d messages", s, blocked_during[s]));
      end
    end
    if (msg_on && msg_rcvd[0] + msg_rcvd[1] == 0) fail("no message delivered");
    $display("longest message delivery: %0d cycles", max_latency_seen);
    if (st_on && frames_rcvd[0] + frames_rcvd[1] == 0) fail("no frame delivered");
    // The link-down runs must reach the abort and discard paths
    if (expect_loss) begin
      checks++;
      if (aborts[0] + aborts[1] == 0) fail("no frame was aborted");
      if ((msg_on && disc_msg[0] + disc_msg[1] == 0) || (st_on && disc_st[0] + disc_st[1] == 0))
        fail("nothing was counted as discarded");
    end
    if (model_on) check_loss_counts();
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
