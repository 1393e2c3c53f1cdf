// ============================================================================
// tb_hsd_credit.sv : two credit units through a lossy field channel
// ============================================================================

`define CHECK(cond, text) \
  begin \
    check_count++; \
    if (!(cond)) fail($sformatf text); \
  end

module tb_hsd_credit;
  import hsd_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int SIDES = 2;
  localparam int WATCHDOG = 400_000;
  localparam int MAX_RET = (1 << CRED_RET_W) - 1;
  localparam int FIELD_DELAY = 1;

  int unsigned                                   error_count;
  int unsigned                                   check_count;
  longint                                        cyc;

  // Plusargs
  int                                            cycles;
  int                                            loss;
  int                                            latency;
  int                                            req_pct;
  int                                            drain_pct;
  int                                            max_slots;
  int                                            flit_cycles;
  string                                         scenario;

  // --------------------------------------------------------------------------
  // DUTs
  // --------------------------------------------------------------------------
  logic                                          clk;
  logic                                          rst_n;
  logic                                          link_clear;
  logic        [      SIDES-1:0]                 pool_load;
  pool_vec_t                                     partner_pool   [SIDES];
  logic        [NUM_CLASSES-1:0]                 req_valid      [SIDES];
  logic        [NUM_CLASSES-1:0][CRED_REQ_W-1:0] req_slots      [SIDES];
  logic        [NUM_CLASSES-1:0]                 gnt            [SIDES];
  logic        [NUM_CLASSES-1:0][CRED_RET_W-1:0] ret            [SIDES];
  cred_field_t                                   tx_field       [SIDES];
  logic        [      SIDES-1:0]                 tx_field_taken;
  logic        [      SIDES-1:0]                 rx_field_valid;
  cred_field_t                                   rx_field       [SIDES];
  pool_vec_t                                     avail          [SIDES];
  logic        [      SIDES-1:0]                 owed;

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    hsd_credit u_dut (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_link_clear    (link_clear),
        .i_pool_load     (pool_load[s]),
        .i_partner_pool  (partner_pool[s]),
        .i_req_valid     (req_valid[s]),
        .i_req_slots     (req_slots[s]),
        .o_gnt           (gnt[s]),
        .i_ret           (ret[s]),
        .o_tx_field      (tx_field[s]),
        .i_tx_field_taken(tx_field_taken[s]),
        .i_rx_field_valid(rx_field_valid[s]),
        .i_rx_field      (rx_field[s]),
        .o_avail         (avail[s]),
        .o_owed          (owed[s])
    );
  end

  function automatic void fail(input string text);
    error_count++;
    $error("cycle %0d: %s", cyc, text);
  endfunction

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  // Side s sends packets into the queues of side 1-s, which frees them and
  // returns the credits through its own credit field.
  typedef struct {
    longint due;
    int     cls;
    int     slots;
  } pkt_t;

  typedef struct {
    longint      due;
    cred_field_t field;
  } field_msg_t;

  pool_vec_t  pool;
  bit         req_on;
  bit         drain_on;
  int         loss_now;
  int         queue_fill   [SIDES] [NUM_CLASSES];
  int         granted      [SIDES] [NUM_CLASSES];
  int         freed        [SIDES] [NUM_CLASSES];
  int         ret_total    [SIDES] [NUM_CLASSES];
  int         ret_hist     [SIDES] [NUM_CLASSES] [4];
  int         reported     [SIDES] [NUM_CLASSES];
  int         rot_expect   [SIDES];
  longint     last_gnt     [SIDES] [NUM_CLASSES];
  longint     wait_limit;
  int         max_wait;
  pkt_t       pkt_q        [SIDES] [          $];
  field_msg_t field_q      [SIDES] [          $];
  int         fields_lost;
  bit         takes_on;
  bit         owed_prev    [SIDES];
  bit         take_prev    [SIDES];
  int         owed_cycles;
  int         owed_kept;
  int         owed_cleared;
  longint     last_rx      [SIDES];
  int         rx_paced;

  task automatic clear_models();
    for (int s = 0; s < SIDES; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_fill[s][c] = 0;
        granted[s][c]    = 0;
        freed[s][c]      = 0;
        ret_total[s][c]  = 0;
        reported[s][c]   = 0;
        last_gnt[s][c]   = cyc;
        for (int h = 0; h < 4; h++) ret_hist[s][c][h] = 0;
      end
      rot_expect[s] = 0;
      owed_prev[s]  = 0;
      take_prev[s]  = 0;
      last_rx[s]    = -1;
      pkt_q[s].delete();
      field_q[s].delete();
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle model
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cyc = cyc + 1;
    if (!rst_n || link_clear) begin
      clear_models();
      for (int s = 0; s < SIDES; s++) begin
        req_valid[s]      <= '0;
        ret[s]            <= '0;
        tx_field_taken[s] <= 1'b0;
        rx_field_valid[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        int peer;
        bit owed_exp;
        peer = 1 - s;

        // A return is owed from the cycle after it is counted until a taken
        // field carries its class at a count that includes it
        owed_exp = 0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if ((ret_hist[s][c][0] & 13'h1FFF) != reported[s][c]) owed_exp = 1;
        end
        `CHECK(owed[s] == owed_exp,
               ("side %0d credit owed %0b, expected %0b", s, owed[s], owed_exp))
        if (owed_exp) owed_cycles++;
        if (take_prev[s] && owed_prev[s] && owed_exp) owed_kept++;
        if (take_prev[s] && owed_prev[s] && !owed_exp) owed_cleared++;
        owed_prev[s] = owed_exp;
        take_prev[s] = tx_field_taken[s];

        // Field as sent: counts from three cycles back, rotate class in order
        if (tx_field_taken[s]) begin
          cred_field_t f;
          field_msg_t  m;
          f = tx_field[s];
          `CHECK(
              f.rotate.cls == 3'(rot_expect[s]),
              ("side %0d rotate entry names class %0d, expected %0d", s, f.rotate.cls, rot_expect[s]))
          if (f.pending.cls == CLS_EMPTY) begin
            for (int c = 0; c < NUM_CLASSES; c++) begin
              if (c != rot_expect[s])
                `CHECK((ret_hist[s][c][FIELD_DELAY] & 13'h1FFF) == reported[s][c],
                       ("side %0d class %0d has unreported returns and no pending entry", s, c))
            end
          end else begin
            `CHECK(f.pending.cls < NUM_CLASSES && f.pending.cls != f.rotate.cls,
                   ("side %0d pending entry names class %0d", s, f.pending.cls))
            `CHECK(int'(f.pending.count) == (ret_hist[s][f.pending.cls][FIELD_DELAY] & 13'h1FFF),
                   ("side %0d pending count %0d for class %0d, expected %0d", s,
                    f.pending.count, f.pending.cls, ret_hist[s][f.pending.cls][FIELD_DELAY]))
            reported[s][f.pending.cls] = int'(f.pending.count);
          end
          if (f.rotate.cls < NUM_CLASSES) begin
            `CHECK(
                int'(f.rotate.count) == (ret_hist[s][f.rotate.cls][FIELD_DELAY] & 13'h1FFF),
                ("side %0d rotate count %0d for class %0d, expected %0d", s, f.rotate.count, f.rotate.cls, ret_hist[s][f.rotate.cls][FIELD_DELAY]))
            reported[s][f.rotate.cls] = int'(f.rotate.count);
          end
          rot_expect[s] = (rot_expect[s] + 1) % NUM_CLASSES;
          m.due = cyc + latency;
          m.field = f;
          if ($urandom_range(999) < loss_now) fields_lost++;
          else field_q[peer].push_back(m);
        end

        // Grants
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (req_valid[s][c] && gnt[s][c]) begin
            pkt_t p;
            `CHECK(
                int'(avail[s][c]) >= int'(req_slots[s][c]),
                ("side %0d class %0d granted %0d slots with %0d available", s, c, req_slots[s][c], avail[s][c]))
            granted[s][c] += int'(req_slots[s][c]);
            p.due   = cyc + latency;
            p.cls   = c;
            p.slots = int'(req_slots[s][c]);
            pkt_q[s].push_back(p);
            if (cyc - last_gnt[s][c] > max_wait) max_wait = int'(cyc - last_gnt[s][c]);
            last_gnt[s][c] = cyc;
          end
          if (!req_valid[s][c]) last_gnt[s][c] = cyc;
          if (req_valid[s][c] && int'(avail[s][c]) >= int'(req_slots[s][c]))
            `CHECK(gnt[s][c],
                   ("side %0d class %0d not granted %0d slots with %0d available", s, c,
                               req_slots[s][c], avail[s][c]))
          `CHECK(int'(avail[s][c]) <= int'(pool[c]) || pool_load[s] || cyc < 4,
                 ("side %0d class %0d holds %0d credits, pool %0d", s, c, avail[s][c], pool[c]))
        end

        // Packets land in the peer's queues, which must have room
        while (pkt_q[s].size() > 0 && pkt_q[s][0].due <= cyc) begin
          pkt_t p;
          p = pkt_q[s].pop_front();
          queue_fill[peer][p.cls] += p.slots;
          `CHECK(queue_fill[peer][p.cls] <= int'(pool[p.cls]),
                 ("side %0d class %0d queue holds %0d slots over its %0d", peer, p.cls,
                  queue_fill[peer][p.cls], pool[p.cls]))
        end

        // Return history, newest first
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int h = 3; h > 0; h--) ret_hist[s][c][h] = ret_hist[s][c][h-1];
          ret_hist[s][c][0] = ret_total[s][c];
        end

        // Queues free slots
        for (int c = 0; c < NUM_CLASSES; c++) begin
          int n;
          n = 0;
          if (drain_on && queue_fill[s][c] > 0 && $urandom_range(99) < drain_pct)
            n = $urandom_range(queue_fill[s][c] < MAX_RET ? queue_fill[s][c] : MAX_RET, 1);
          queue_fill[s][c] -= n;
          freed[s][c] += n;
          ret_total[s][c] += n;
          ret[s][c] <= CRED_RET_W'(n);
        end

        // Requests: a waiting request is held, a new one may follow a grant
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (!req_valid[s][c] || gnt[s][c]) begin
            if (req_on && $urandom_range(99) < req_pct) begin
              req_valid[s][c] <= 1'b1;
              req_slots[s][c] <= CRED_REQ_W'($urandom_range(max_slots, 1));
            end else begin
              req_valid[s][c] <= 1'b0;
            end
          end
        end

        // One credit field per flit
        tx_field_taken[s] <= takes_on && ((cyc % flit_cycles) == s);

        // Fields arriving
        rx_field_valid[s] <= 1'b0;
        if (field_q[s].size() > 0 && field_q[s][0].due <= cyc) begin
          field_msg_t m;
          m = field_q[s].pop_front();
          rx_field_valid[s] <= 1'b1;
          rx_field[s]       <= m.field;
          if (last_rx[s] >= 0 && cyc - last_rx[s] == flit_cycles) rx_paced++;
          last_rx[s] = cyc;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic load_pools();
    @(negedge clk);
    pool_load = '1;
    @(negedge clk);
    pool_load = '0;
  endtask

  // Stops requests, lets the queues drain and checks that every credit came
  // back through the fields alone
  task automatic quiesce_check(input string where);
    req_on   = 0;
    drain_on = 1;
    loss_now = loss;
    wait_cycles(4000);
    for (int s = 0; s < SIDES; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        `CHECK(queue_fill[1-s][c] == 0,
               ("%s: side %0d class %0d queue not drained", where, 1 - s, c))
        `CHECK(avail[s][c] == pool[c],
               ("%s: side %0d class %0d has %0d of %0d credits", where, s, c, avail[s][c], pool[c]))
        `CHECK(granted[s][c] == freed[1-s][c],
               ("%s: side %0d class %0d granted %0d, freed %0d", where, s, c, granted[s][c],
                freed[1-s][c]))
      end
    end
  endtask

  function automatic bit queues_empty();
    for (int s = 0; s < SIDES; s++) begin
      if (pkt_q[s].size() != 0) return 0;
      for (int c = 0; c < NUM_CLASSES; c++) if (queue_fill[s][c] != 0) return 0;
    end
    return 1;
  endfunction

  // Classes whose available count lacks some of the slots that the peer
  // has freed. The count equals the pool less the slots granted plus those
  // applied from the fields.
  function automatic int short_classes();
    int count;
    count = 0;
    for (int s = 0; s < SIDES; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (int'(avail[s][c]) + granted[s][c] - int'(pool[c]) != freed[1-s][c]) count++;
      end
    end
    return count;
  endfunction

  // Cycles until no class is short, or -1 when that takes longer than limit
  task automatic wait_refreshed(output int taken, input int limit);
    longint start;
    start = cyc;
    taken = -1;
    while (taken < 0 && cyc - start <= limit) begin
      if (short_classes() == 0) taken = int'(cyc - start);
      else @(negedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("loss=%d", loss)) loss = 0;
    if (!$value$plusargs("latency=%d", latency)) latency = 30;
    if (!$value$plusargs("req_pct=%d", req_pct)) req_pct = 50;
    if (!$value$plusargs("drain_pct=%d", drain_pct)) drain_pct = 30;
    if (!$value$plusargs("max_slots=%d", max_slots)) max_slots = 33;
    if (!$value$plusargs("flit_cycles=%d", flit_cycles)) flit_cycles = 4;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";

    pool       = default_pools();
    rst_n      = 1'b0;
    link_clear = 1'b0;
    pool_load  = '0;
    req_on     = 0;
    drain_on   = 1;
    loss_now   = loss;
    max_wait   = 0;
    cyc        = 0;
    takes_on   = 1;
    for (int s = 0; s < SIDES; s++) begin
      partner_pool[s]   = pool;
      req_valid[s]      = '0;
      req_slots[s]      = '0;
      ret[s]            = '0;
      tx_field_taken[s] = 1'b0;
      rx_field_valid[s] = 1'b0;
      rx_field[s]       = '0;
    end
    clear_models();

    rx_paced = 0;

    wait_cycles(5);
    @(negedge clk);
    rst_n  = 1'b1;

    // Nothing is granted before the pool is loaded
    req_on = 1;
    wait_cycles(50);
    for (int s = 0; s < SIDES; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++)
        `CHECK(granted[s][c] == 0, ("side %0d class %0d granted before the pool load", s, c))
    end
    load_pools();

    case (scenario)
      // Every class saturated with slow queues, then a burst of lost fields
      "busy_loss": begin
        req_pct = 100;
        for (int r = 0; r < 4; r++) begin
          loss_now = 1000;
          wait_cycles(300 + r * 37);
          loss_now = loss;
          max_wait = 0;
          for (int s = 0; s < SIDES; s++)
          for (int c = 0; c < NUM_CLASSES; c++) last_gnt[s][c] = cyc;
          wait_cycles(cycles / 4);
          `CHECK(max_wait < int'(wait_limit), ("a class waited %0d cycles for credits", max_wait))
        end
        quiesce_check("busy");
      end

      // Returns while no field is taken, as in low-power idle, stay owed until
      // fields carry them again
      "owed": begin
        for (int r = 0; r < 4; r++) begin
          req_on   = 1;
          drain_on = 0;
          wait_cycles(200 + 31 * r);
          req_on = 0;
          wait_cycles(latency + 10);
          takes_on = 0;
          wait_cycles(20);
          for (int s = 0; s < SIDES; s++)
            `CHECK(!owed[s], ("side %0d owes credits before any return", s))
          drain_on = 1;
          wait_cycles(300);
          for (int s = 0; s < SIDES; s++)
            `CHECK(owed[s], ("side %0d owes nothing after returns", s))
          takes_on = 1;
          wait_cycles(600);
          for (int s = 0; s < SIDES; s++)
            `CHECK(!owed[s], ("side %0d still owes after the fields", s))
        end
        quiesce_check("owed");
        `CHECK(owed_kept > 0, ("no take left a later return owed"))
      end

      // Every field is lost while the queues drain, pending entries included,
      // so only the rotate entries can bring the counts back. Seven flits
      // carry every class, and each then needs the field latency and the four
      // cycles to the count, plus two cycles of testbench registers. The
      // queues stop freeing slots meanwhile, because a request still held
      // would otherwise be granted and its return sent as a pending entry.
      "refresh": begin
        for (int r = 0; r < 4; r++) begin
          int limit;
          int taken;
          int short_count;

          req_on   = 1;
          drain_on = 0;
          wait_cycles(200 + 23 * r);
          req_on = 0;
          wait_cycles(latency + 10);

          loss_now = 1000;
          drain_on = 1;
          for (int left = 4000; left > 0 && !queues_empty(); left--) @(negedge clk);
          `CHECK(queues_empty(), ("refresh: queues not drained"))
          wait_cycles(3 * NUM_CLASSES * flit_cycles);

          @(negedge clk);
          short_count = short_classes();
          `CHECK(short_count > 0, ("refresh: no class short of credits after the lost fields"))

          loss_now = 0;
          drain_on = 0;
          limit = NUM_CLASSES * flit_cycles + latency + 4 + 2;
          wait_refreshed(taken, limit + 100);
          `CHECK(taken >= 0 && taken <= limit,
                 ("refresh: %0d classes took %0d cycles to refill, limit %0d", short_count,
                  taken, limit))
          $display(
              "RESULT refresh round %0d: %0d classes short, refilled after %0d cycles (limit %0d)",
              r, short_count, taken, limit);
        end
        quiesce_check("refresh");
      end

      // Link clear under traffic, then a fresh pool load
      "clear": begin
        for (int r = 0; r < 3; r++) begin
          wait_cycles(cycles / 3);
          @(negedge clk);
          link_clear = 1'b1;
          @(negedge clk);
          link_clear = 1'b0;
          wait_cycles(20);
          load_pools();
        end
        quiesce_check("clear");
      end

      // A retrain confirms the pool with credits in use
      "reload": begin
        for (int r = 0; r < 3; r++) begin
          wait_cycles(cycles / 3);
          load_pools();
        end
        quiesce_check("reload");
      end

      default: begin
        wait_cycles(cycles);
        quiesce_check("random");
      end
    endcase

    $display("RESULT granted=%0d/%0d fields_lost=%0d max_wait=%0d checks=%0d",
             granted[0][0] + granted[0][6], granted[1][0] + granted[1][6], fields_lost, max_wait,
             check_count);
    $display("RESULT owed cycles=%0d kept by a take=%0d cleared by a take=%0d", owed_cycles,
             owed_kept, owed_cleared);
    $display("RESULT fields received %0d cycles after the previous one=%0d", flit_cycles, rx_paced);
    `CHECK(owed_cleared > 0, ("no take cleared the credits owed"))
    `CHECK(rx_paced > 0, ("no field followed another at the flit rate"))
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", error_count);
    $finish;
  end

  initial begin
    if (!$value$plusargs("wait_limit=%d", wait_limit)) wait_limit = 400;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
