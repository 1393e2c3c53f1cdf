// ============================================================================
// tb_hsd_sb.sv : two sidebands back to back through a faulty wire
// ============================================================================

// The message is only formatted when the check fails
`define CHECK(cond, text) \
  begin \
    check_count++; \
    if (!(cond)) fail(text); \
  end

module tb_hsd_sb;
  import hsd_pkg::*;

  import "DPI-C" function int unsigned hsd_zlib_crc32(
    input bit [2047:0] data,
    input int          nbytes
  );

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int SIDES = 2;
  localparam int KINDS = 2;
  localparam int TRAIN = 0;
  localparam int REG = 1;
  localparam int BIT_CYCLES = SB_BIT_CYCLES;
  localparam int MIN_RISE_GAP = (SB_GAP_BITS + 1) * SB_BIT_CYCLES;
  localparam int QUIET_CYCLES = 2048;
  localparam int WATCHDOG = 2_000_000;

  int unsigned        error_count;
  int unsigned        check_count;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT ports
  // --------------------------------------------------------------------------
  logic               clk;
  logic               rst_n       [SIDES];
  logic               tx_clk      [SIDES];
  logic               tx_data     [SIDES];
  logic               rx_clk      [SIDES];
  logic               rx_data     [SIDES];
  logic        [15:0] timeout;
  logic        [ 3:0] retry_limit;

  logic               req_valid   [SIDES] [KINDS];
  sb_payload_t        req_payload [SIDES] [KINDS];
  logic               req_ready   [SIDES] [KINDS];
  logic               rsp_valid   [SIDES] [KINDS];
  sb_payload_t        rsp_payload [SIDES] [KINDS];
  logic               req_fail    [SIDES] [KINDS];
  logic               ind_valid   [SIDES] [KINDS];
  sb_payload_t        ind_payload [SIDES] [KINDS];
  logic               ind_hello   [SIDES];
  logic               ans_valid   [SIDES] [KINDS];
  sb_payload_t        ans_payload [SIDES] [KINDS];
  logic               evt_crc_err [SIDES];
  logic               evt_retry   [SIDES];
  logic               evt_give_up [SIDES];

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    hsd_sb u_sb (
        .i_clk             (clk),
        .i_rst_n           (rst_n[s]),
        .o_sb_clk          (tx_clk[s]),
        .o_sb_data         (tx_data[s]),
        .i_sb_clk          (rx_clk[s]),
        .i_sb_data         (rx_data[s]),
        .i_timeout         (timeout),
        .i_retry_limit     (retry_limit),
        .i_treq_valid      (req_valid[s][TRAIN]),
        .i_treq_payload    (req_payload[s][TRAIN]),
        .o_treq_ready      (req_ready[s][TRAIN]),
        .o_trsp_valid      (rsp_valid[s][TRAIN]),
        .o_trsp_payload    (rsp_payload[s][TRAIN]),
        .o_treq_fail       (req_fail[s][TRAIN]),
        .o_tind_valid      (ind_valid[s][TRAIN]),
        .o_tind_payload    (ind_payload[s][TRAIN]),
        .o_tind_hello      (ind_hello[s]),
        .i_tind_rsp_valid  (ans_valid[s][TRAIN]),
        .i_tind_rsp_payload(ans_payload[s][TRAIN]),
        .i_rreq_valid      (req_valid[s][REG]),
        .i_rreq_payload    (req_payload[s][REG]),
        .o_rreq_ready      (req_ready[s][REG]),
        .o_rrsp_valid      (rsp_valid[s][REG]),
        .o_rrsp_payload    (rsp_payload[s][REG]),
        .o_rreq_fail       (req_fail[s][REG]),
        .o_rind_valid      (ind_valid[s][REG]),
        .o_rind_payload    (ind_payload[s][REG]),
        .i_rind_rsp_valid  (ans_valid[s][REG]),
        .i_rind_rsp_payload(ans_payload[s][REG]),
        .o_evt_crc_err     (evt_crc_err[s]),
        .o_evt_retry       (evt_retry[s]),
        .o_evt_give_up     (evt_give_up[s])
    );
  end

  function automatic void fail(input string text);
    error_count++;
    $error("%0t: %s", $time, text);
  endfunction


  // --------------------------------------------------------------------------
  // Wire model: direction d runs from side d to side 1-d. A corrupted frame
  // has one data bit flipped or one clock pulse removed.
  // --------------------------------------------------------------------------
  int corrupt_per_mille[SIDES];
  int corrupt_next     [SIDES];
  bit cut              [SIDES];
  int corrupted        [SIDES];
  int wire_idle        [SIDES];
  int wire_rises       [SIDES];
  bit wire_prev        [SIDES];
  bit frame_bad        [SIDES];
  bit frame_drop       [SIDES];
  int frame_bit        [SIDES];
  bit bad_log          [SIDES] [$];
  bit debug;

  always @(posedge clk) begin
    for (int d = 0; d < SIDES; d++) begin
      bit c;
      bit x;
      c = tx_clk[d];
      x = tx_data[d];
      // A transmitter in reset starts no frame. Its clock output can hold a
      // random level up to the first reset edge, and a frame cut by a reset
      // never reaches the monitor, so either would shift the fate of every
      // later frame in bad_log by one.
      if (!rst_n[d]) begin
        bad_log[d].delete();
        frame_bad[d] = 1'b0;
        wire_idle[d] = 2 * BIT_CYCLES;
      end else if (c && !wire_prev[d]) begin
        if (wire_idle[d] >= 2 * BIT_CYCLES) begin
          wire_rises[d] = 0;
          frame_bad[d] = cut[d] || (corrupt_next[d] > 0) ||
              ($urandom_range(999) < corrupt_per_mille[d]);
          if (corrupt_next[d] > 0) corrupt_next[d]--;
          frame_drop[d] = $urandom_range(1);
          frame_bit[d]  = $urandom_range(SB_FRAME_W - 1);
          if (frame_bad[d]) corrupted[d]++;
          bad_log[d].push_back(frame_bad[d]);
        end
        wire_rises[d]++;
        wire_idle[d] = 0;
      end else if (!c) begin
        wire_idle[d]++;
      end
      wire_prev[d] = c;
      if (frame_bad[d] && c && (wire_rises[d] == frame_bit[d] + 1)) begin
        if (frame_drop[d]) c = 1'b0;
        else x = !x;
      end
      rx_clk[1-d]  <= c;
      rx_data[1-d] <= x;
    end
  end

  // --------------------------------------------------------------------------
  // Frame monitor on each transmitter: waveform, length and CRC
  // --------------------------------------------------------------------------
  int            mon_bits  [SIDES];
  int            mon_last  [SIDES];
  int            mon_high  [SIDES];
  bit            mon_prev  [SIDES];
  bit     [ 3:0] mon_data  [SIDES];
  bit     [95:0] mon_frame [SIDES];
  int            mon_cycle;
  int            lost      [SIDES] [KINDS];
  int            frames    [SIDES];
  sb_op_e        op_log    [SIDES] [    $];

  always @(posedge clk) begin
    mon_cycle++;
    for (int s = 0; s < SIDES; s++) begin
      bit c;
      bit x;
      c = tx_clk[s];
      x = tx_data[s];
      if (!rst_n[s]) begin
        mon_bits[s] = 0;
        mon_prev[s] = 0;
        mon_high[s] = 0;
        mon_last[s] = -1000;
      end else begin
        mon_data[s] = {mon_data[s][2:0], x};
        if (c) mon_high[s]++;
        if (c && !mon_prev[s]) begin
          if (mon_bits[s] == 0) begin
            `CHECK(mon_data[s][3] == 1'b0, $sformatf("side %0d: data not low before a frame", s));
            `CHECK(mon_cycle - mon_last[s] >= MIN_RISE_GAP, $sformatf(
                   "side %0d: frame starts %0d cycles after the last clock edge",
                   s,
                   mon_cycle - mon_last[s]
                   ));
          end else begin
            `CHECK(mon_cycle - mon_last[s] == BIT_CYCLES, $sformatf(
                   "side %0d: bit period of %0d cycles", s, mon_cycle - mon_last[s]));
          end
          if (mon_bits[s] < SB_FRAME_W) mon_frame[s][mon_bits[s]] = x;
          mon_bits[s]++;
          mon_last[s] = mon_cycle;
          mon_high[s] = 1;
        end
        if (!c && mon_prev[s]) begin
          `CHECK(mon_high[s] == BIT_CYCLES / 2, $sformatf(
                 "side %0d: clock high for %0d cycles", s, mon_high[s]));
        end
        // Data must hold for two cycles before and after each rising edge
        if (mon_bits[s] > 0 && (mon_cycle - mon_last[s] == 1)) begin
          `CHECK((mon_data[s] == 4'b0000) || (mon_data[s] == 4'b1111), $sformatf(
                 "side %0d: data moved near a rising clock edge", s));
        end
        if (mon_bits[s] > 0 && (mon_cycle - mon_last[s] == 2 * BIT_CYCLES)) begin
          bit      [2047:0] bytes;
          sb_msg_t          msg;
          `CHECK(x == 1'b0, $sformatf("side %0d: data not low after a frame", s));
          `CHECK(mon_bits[s] == SB_FRAME_W, $sformatf("side %0d: frame of %0d bits", s, mon_bits[s]
                 ));
          msg = mon_frame[s][SB_MSG_W-1:0];
          bytes = '0;
          bytes[SB_MSG_W-1:0] = msg;
          `CHECK(hsd_zlib_crc32(bytes, SB_MSG_W / 8) == mon_frame[s][SB_FRAME_W-1:SB_MSG_W],
                 $sformatf("side %0d: frame CRC differs from zlib", s));
          op_log[s].push_back(msg.opcode);
          if (debug) begin
            $display("%0t: side %0d sends %s tag %0d id %0h%s", $time, s, msg.opcode.name(),
                     msg.tag, id_of(msg.payload),
                     (bad_log[s].size() > 0 && bad_log[s][0]) ? " (corrupted)" : "");
          end
          // A lost frame counts against the request it belongs to
          if (bad_log[s].size() > 0 && bad_log[s][0]) begin
            case (msg.opcode)
              SB_OP_TREQ: lost[s][TRAIN]++;
              SB_OP_TRSP: lost[1-s][TRAIN]++;
              SB_OP_RREQ: lost[s][REG]++;
              SB_OP_RRSP: lost[1-s][REG]++;
              default: ;
            endcase
          end
          if (bad_log[s].size() > 0) void'(bad_log[s].pop_front());
          frames[s]++;
          mon_bits[s] = 0;
        end
      end
      mon_prev[s] = c;
    end
  end

  // --------------------------------------------------------------------------
  // Responder agents: the answer carries an execution count, so a request
  // executed twice would be visible.
  // --------------------------------------------------------------------------
  int          epoch            [SIDES];
  int          executed         [SIDES] [KINDS];
  int          presented        [SIDES] [KINDS] [int unsigned];
  sb_payload_t produced         [SIDES] [KINDS] [int unsigned];
  sb_payload_t produced_old     [SIDES] [KINDS] [int unsigned];
  bit          allow_repeat;
  int          answer_delay_max;

  function automatic int unsigned id_of(input sb_payload_t p);
    return p[SB_PAYLOAD_W-1:24];
  endfunction

  task automatic responder(input int s, input int k);
    forever begin
      @(posedge clk);
      if (rst_n[s] && ind_valid[s][k]) begin
        int unsigned id;
        int          my_epoch;
        bit          hello;
        sb_payload_t answer;
        id    = id_of(ind_payload[s][k]);
        hello = (k == TRAIN) && (ind_payload[s][k][3:0] == SB_TCODE_HELLO);
        if (k == TRAIN) begin
          `CHECK(ind_hello[s] == hello, $sformatf(
                 "side %0d: hello flag %0b for code %0d", s, ind_hello[s], ind_payload[s][k][3:0]));
        end
        if (presented[s][k].exists(id)) begin
          presented[s][k][id]++;
          `CHECK(hello || allow_repeat, $sformatf(
                 "side %0d kind %0d: request %0h presented again", s, k, id));
        end else begin
          presented[s][k][id] = 1;
        end
        if (produced[s][k].exists(id)) produced_old[s][k][id] = produced[s][k][id];
        executed[s][k]++;
        answer = {id, 8'(executed[s][k]), ind_payload[s][k][15:0]};
        produced[s][k][id] = answer;
        my_epoch = epoch[s];
        repeat ($urandom_range(answer_delay_max)) @(posedge clk);
        if (epoch[s] == my_epoch) begin
          ans_valid[s][k]   <= 1'b1;
          ans_payload[s][k] <= answer;
          @(posedge clk);
          ans_valid[s][k] <= 1'b0;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Requesters and the completion scoreboard
  // --------------------------------------------------------------------------
  bit          busy       [SIDES] [KINDS];
  int unsigned busy_id    [SIDES] [KINDS];
  bit          expect_fail[SIDES] [KINDS];
  int          completed  [SIDES] [KINDS];
  int          failures   [SIDES] [KINDS];
  int          retries    [SIDES];
  int          give_ups   [SIDES];
  int          crc_errors [SIDES];
  int unsigned next_id;

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (rst_n[s]) begin
        for (int k = 0; k < KINDS; k++) begin
          if (rsp_valid[s][k]) begin
            int unsigned id;
            id = busy_id[s][k];
            `CHECK(busy[s][k], $sformatf(
                   "side %0d kind %0d: response with nothing outstanding", s, k));
            `CHECK(!expect_fail[s][k], $sformatf("side %0d kind %0d: response on a cut wire", s, k
                   ));
            `CHECK(produced[1-s][k].exists(id
                   ) &&
                       ((rsp_payload[s][k] == produced[1-s][k][id]) || (produced_old[1-s][k].exists(
                   id) && rsp_payload[s][k] == produced_old[1-s][k][id])), $sformatf(
                   "side %0d kind %0d: response %0h does not match request %0h",
                   s,
                   k,
                   rsp_payload[s][k],
                   id
                   ));
            `CHECK(lost[s][k] <= int'(retry_limit), $sformatf(
                   "side %0d kind %0d: response after %0d lost frames", s, k, lost[s][k]));
            busy[s][k] = 1'b0;
            completed[s][k]++;
          end
          // A give-up is expected on a cut wire or after every sending of
          // the request lost either the request or its answer
          if (req_fail[s][k]) begin
            `CHECK(busy[s][k] && (expect_fail[s][k] || lost[s][k] > int'(retry_limit)), $sformatf(
                   "side %0d kind %0d: give-up after %0d lost frames", s, k, lost[s][k]));
            busy[s][k] = 1'b0;
            failures[s][k]++;
          end
        end
        if (evt_retry[s]) retries[s]++;
        if (evt_retry[s] && debug) $display("%0t: side %0d resend", $time, s);
        if (evt_give_up[s]) give_ups[s]++;
        if (evt_crc_err[s]) crc_errors[s]++;
      end
    end
  end

  function automatic sb_payload_t make_payload(input int k, input logic [3:0] code);
    sb_payload_t p;
    p = {next_id, $urandom()} >> 8;
    p[SB_PAYLOAD_W-1:24] = next_id;
    next_id++;
    if (k == TRAIN) p[3:0] = code;
    return p;
  endfunction

  function automatic logic [3:0] any_code();
    return 4'($urandom_range(15, 1));
  endfunction

  // A reset of the side withdraws the request, which is then offered again
  task automatic issue(input int s, input int k, input sb_payload_t p);
    int my_epoch;
    @(posedge clk);
    forever begin
      my_epoch = epoch[s];
      req_valid[s][k]   <= 1'b1;
      req_payload[s][k] <= p;
      @(posedge clk);
      while (!req_ready[s][k] && epoch[s] == my_epoch) @(posedge clk);
      if (epoch[s] == my_epoch) break;
      while (!rst_n[s]) @(posedge clk);
    end
    req_valid[s][k] <= 1'b0;
    busy[s][k]    = 1'b1;
    busy_id[s][k] = id_of(p);
    lost[s][k]    = 0;
  endtask

  task automatic wait_idle(input int s, input int k);
    while (busy[s][k]) @(posedge clk);
  endtask

  task automatic wait_all_idle();
    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < KINDS; k++) wait_idle(s, k);
    end
    repeat (2000) @(posedge clk);
  endtask

  bit traffic_on  [SIDES][KINDS];
  int traffic_left[SIDES][KINDS];

  task automatic traffic(input int s, input int k);
    forever begin
      @(posedge clk);
      if (traffic_on[s][k] && traffic_left[s][k] > 0 && !busy[s][k] && rst_n[s]) begin
        repeat ($urandom_range(300)) @(posedge clk);
        issue(s, k, make_payload(k, any_code()));
        traffic_left[s][k]--;
      end
    end
  endtask

  // Exact quiet time after a reset of one side, with +quiet_exact. Only
  // resets from reset_side are measured, because they change at a clock
  // edge through a nonblocking assignment.
  bit quiet_exact;
  bit quiet_armed [SIDES];
  bit quiet_open  [SIDES];
  int quiet_count [SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n[s]) begin
        quiet_count[s] = 0;
        quiet_open[s]  = quiet_armed[s];
      end else if (quiet_open[s]) begin
        if (req_ready[s][TRAIN] || req_ready[s][REG]) begin
          quiet_open[s] = 1'b0;
          `CHECK(quiet_count[s] == QUIET_CYCLES && req_ready[s][TRAIN] && req_ready[s][REG],
                 $sformatf("side %0d: ready after %0d quiet cycles, expected %0d", s,
                           quiet_count[s], QUIET_CYCLES))
        end else begin
          quiet_count[s]++;
        end
      end
    end
  end

  task automatic reset_side(input int s);
    epoch[s]++;
    quiet_armed[s] = quiet_exact;
    rst_n[s] <= 1'b0;
    for (int k = 0; k < KINDS; k++) begin
      req_valid[s][k] <= 1'b0;
      ans_valid[s][k] <= 1'b0;
      busy[s][k] = 1'b0;
      presented[s][k].delete();
    end
    repeat (4) @(posedge clk);
    rst_n[s] <= 1'b1;
    @(posedge clk);
    // Requests wait out the quiet time after reset
    for (int c = 0; c < QUIET_CYCLES - 8; c++) begin
      @(posedge clk);
      `CHECK(!req_ready[s][TRAIN] && !req_ready[s][REG], $sformatf(
             "side %0d: request accepted %0d cycles after reset", s, c));
    end
    while (!req_ready[s][TRAIN]) @(posedge clk);
  endtask

  // Snapshot of event counters for per-phase checks
  int base_corrupted[SIDES];
  int base_crc      [SIDES];
  int base_retries  [SIDES];
  int base_give_ups [SIDES];

  function automatic void snapshot();
    for (int s = 0; s < SIDES; s++) begin
      base_corrupted[s] = corrupted[s];
      base_crc[s]       = crc_errors[s];
      base_retries[s]   = retries[s];
      base_give_ups[s]  = give_ups[s];
    end
  endfunction

  function automatic void check_counts(input string phase, input bit exact_retries);
    int all_corrupted;
    int all_retries;
    int all_give_ups;
    all_corrupted = 0;
    all_retries   = 0;
    all_give_ups  = 0;
    for (int d = 0; d < SIDES; d++) begin
      `CHECK(crc_errors[1-d] - base_crc[1-d] == corrupted[d] - base_corrupted[d], $sformatf(
             "%s: side %0d dropped %0d frames, %0d were corrupted",
             phase,
             1 - d,
             crc_errors[1-d] - base_crc[1-d],
             corrupted[d] - base_corrupted[d]
             ));
      all_corrupted += corrupted[d] - base_corrupted[d];
      all_retries += retries[d] - base_retries[d];
      all_give_ups += give_ups[d] - base_give_ups[d];
    end
    // Every lost frame causes one resend, except the last loss of a request
    // that is given up
    if (exact_retries) begin
      `CHECK(all_retries == all_corrupted - all_give_ups, $sformatf(
             "%s: %0d resends for %0d corrupted frames and %0d give-ups",
             phase,
             all_retries,
             all_corrupted,
             all_give_ups
             ));
    end
    $display("RESULT %s corrupted=%0d resends=%0d give-ups=%0d", phase, all_corrupted, all_retries,
             all_give_ups);
  endfunction

  // Waits until side s has started n more frames and returns their opcodes
  task automatic expect_ops(input int s, input sb_op_e ops[$], input string phase);
    int start;
    start = op_log[s].size();
    while (op_log[s].size() < start + ops.size()) @(posedge clk);
    for (int i = 0; i < ops.size(); i++) begin
      `CHECK(op_log[s][start+i] == ops[i], $sformatf(
             "%s: frame %0d is %s, expected %s", phase, i, op_log[s][start+i].name(), ops[i].name()
             ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  task automatic phase_clean(input int count);
    snapshot();
    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < KINDS; k++) begin
        traffic_left[s][k] = count;
        traffic_on[s][k]   = 1'b1;
      end
    end
    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < KINDS; k++) while (traffic_left[s][k] > 0) @(posedge clk);
    end
    wait_all_idle();
    check_counts("clean", 1'b1);
    for (int s = 0; s < SIDES; s++) begin
      `CHECK(retries[s] == base_retries[s], "clean: resend without corruption");
    end
  endtask

  task automatic phase_corrupt(input int count, input int per_mille);
    snapshot();
    // Some requests lose every sending and are given up
    retry_limit          = 4'd3;
    corrupt_per_mille[0] = per_mille;
    corrupt_per_mille[1] = per_mille;
    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < KINDS; k++) traffic_left[s][k] = count;
    end
    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < KINDS; k++) while (traffic_left[s][k] > 0) @(posedge clk);
    end
    wait_all_idle();
    corrupt_per_mille[0] = 0;
    corrupt_per_mille[1] = 0;
    retry_limit          = 4'd3;
    check_counts("corrupt", 1'b1);
  endtask

  // The wire from B to A is cut: A's requests reach B once, every answer
  // is lost, and A gives up after the resend limit.
  task automatic phase_give_up();
    sb_payload_t p;
    int          executed_before;
    int          failed_before   [KINDS];
    snapshot();
    failed_before[TRAIN] = failures[0][TRAIN];
    failed_before[REG] = failures[0][REG];
    cut[1] = 1'b1;
    expect_fail[0][TRAIN] = 1'b1;
    expect_fail[0][REG] = 1'b1;
    p = make_payload(TRAIN, any_code());
    issue(0, TRAIN, p);
    executed_before = executed[1][TRAIN];
    repeat (100) @(posedge clk);
    issue(0, REG, make_payload(REG, 0));
    wait_idle(0, TRAIN);
    wait_idle(0, REG);
    repeat (2000) @(posedge clk);
    `CHECK(
        failures[0][TRAIN] - failed_before[TRAIN] == 1
           && failures[0][REG] - failed_before[REG] == 1,
        "give-up: no failure reported");
    `CHECK(give_ups[0] - base_give_ups[0] == 2, $sformatf(
           "give-up: %0d give-up events", give_ups[0] - base_give_ups[0]));
    `CHECK(
        retries[0] - base_retries[0] == 2 * int'(retry_limit), $sformatf(
        "give-up: %0d resends, limit %0d per request", retries[0] - base_retries[0], retry_limit));
    `CHECK(executed[1][TRAIN] == executed_before + 1, "give-up: resent request executed again");
    `CHECK(crc_errors[0] - base_crc[0] == corrupted[1] - base_corrupted[1],
           "give-up: dropped frames differ from corrupted frames");
    cut[1] = 1'b0;
    expect_fail[0][TRAIN] = 1'b0;
    expect_fail[0][REG] = 1'b0;
    $display("RESULT give_up resends=%0d", retries[0] - base_retries[0]);
  endtask

  // Hellos bypass the cache and clear both caches; other repeats are served
  // from the cache of their own kind.
  task automatic phase_cache();
    sb_payload_t hello;
    sb_payload_t reg_req;
    sb_payload_t train_req;
    int unsigned id;
    allow_repeat = 1'b1;

    // Identical hello after a reset of A is presented again
    reset_side(0);
    hello = make_payload(TRAIN, SB_TCODE_HELLO);
    issue(0, TRAIN, hello);
    wait_idle(0, TRAIN);
    reset_side(0);
    issue(0, TRAIN, hello);
    wait_idle(0, TRAIN);
    `CHECK(presented[1][TRAIN][id_of(hello)] == 2, "cache: repeated hello not presented");

    // Identical register request after a reset is answered from the cache
    reset_side(0);
    reg_req = make_payload(REG, 0);
    issue(0, REG, reg_req);
    wait_idle(0, REG);
    reset_side(0);
    issue(0, REG, reg_req);
    wait_idle(0, REG);
    `CHECK(presented[1][REG][id_of(reg_req)] == 1, "cache: repeated register request executed");

    // The same after a hello is presented again
    reset_side(0);
    issue(0, TRAIN, make_payload(TRAIN, SB_TCODE_HELLO));
    wait_idle(0, TRAIN);
    issue(0, REG, reg_req);
    wait_idle(0, REG);
    `CHECK(presented[1][REG][id_of(reg_req)] == 2, "cache: hello did not clear the cache");

    // Identical training request after a reset is answered from the cache
    reset_side(0);
    train_req = make_payload(TRAIN, 4'd5);
    issue(0, TRAIN, train_req);
    wait_idle(0, TRAIN);
    reset_side(0);
    issue(0, TRAIN, train_req);
    wait_idle(0, TRAIN);
    `CHECK(presented[1][TRAIN][id_of(train_req)] == 1, "cache: repeated training request executed");
    allow_repeat = 1'b0;

    // A lost register answer is served from its own cache even though a
    // training exchange ran in between.
    snapshot();
    reg_req = make_payload(REG, 0);
    fork
      issue(0, REG, reg_req);
      begin
        @(posedge clk iff ind_valid[1][REG]);
        corrupt_next[1] = 1;
      end
    join
    issue(0, TRAIN, make_payload(TRAIN, any_code()));
    wait_idle(0, TRAIN);
    wait_idle(0, REG);
    id = id_of(reg_req);
    `CHECK(presented[1][REG][id] == 1, "cache: lost register answer executed twice");
    `CHECK(retries[0] - base_retries[0] == 1, "cache: lost register answer not resent once");
    $display("RESULT cache checks done");
  endtask

  // Responses go first, then training requests, then register requests
  task automatic phase_priority();
    sb_op_e expected[$];
    repeat (1000) @(posedge clk);
    answer_delay_max = 0;

    // A pending answer beats a pending training request: B's request
    // arrives while A sends a register request and holds a training request.
    fork
      issue(1, TRAIN, make_payload(TRAIN, any_code()));
      begin
        repeat (200) @(posedge clk);
        issue(0, REG, make_payload(REG, 0));
        repeat (4) @(posedge clk);
        issue(0, TRAIN, make_payload(TRAIN, any_code()));
      end
    join_none
    expected = {SB_OP_RREQ, SB_OP_TRSP, SB_OP_TREQ};
    expect_ops(0, expected, "priority answer");
    wait_all_idle();

    // A training request beats a register request
    fork
      issue(1, REG, make_payload(REG, 0));
      begin
        @(posedge clk iff ind_valid[0][REG]);
        @(posedge clk iff tx_clk[0]);
        fork
          issue(0, REG, make_payload(REG, 0));
          issue(0, TRAIN, make_payload(TRAIN, any_code()));
        join
      end
    join_none
    expected = {SB_OP_RRSP, SB_OP_TREQ, SB_OP_RREQ};
    expect_ops(0, expected, "priority request");
    wait_all_idle();
    answer_delay_max = 30;
  endtask

  // With a timeout shorter than the round trip every request is resent
  // before its answer arrives, so the answer to the resend reaches a
  // requester that has moved on to the next tag and must be ignored.
  task automatic phase_stale(input int count);
    int executed_before;
    snapshot();
    timeout         = 16'd600;
    executed_before = executed[1][REG];
    for (int i = 0; i < count; i++) begin
      issue(0, REG, make_payload(REG, 0));
      wait_idle(0, REG);
    end
    repeat (3000) @(posedge clk);
    timeout = 16'd2500;
    `CHECK(executed[1][REG] - executed_before == count, $sformatf(
           "stale: %0d executions for %0d requests", executed[1][REG] - executed_before, count));
    `CHECK(retries[0] - base_retries[0] >= count, $sformatf(
           "stale: %0d resends for %0d requests", retries[0] - base_retries[0], count));
    $display("RESULT stale resends=%0d", retries[0] - base_retries[0]);
  endtask

  // Reset of each side in the middle of traffic
  task automatic phase_reset(input int count);
    allow_repeat = 1'b0;
    for (int r = 0; r < SIDES; r++) begin
      for (int s = 0; s < SIDES; s++) begin
        for (int k = 0; k < KINDS; k++) traffic_left[s][k] = count;
      end
      repeat ($urandom_range(3000, 800)) @(posedge clk);
      // Requests of the other side may be presented again after the reset
      allow_repeat = 1'b1;
      reset_side(r);
      for (int s = 0; s < SIDES; s++) begin
        for (int k = 0; k < KINDS; k++) while (traffic_left[s][k] > 0) @(posedge clk);
      end
      wait_all_idle();
      allow_repeat = 1'b0;
    end
    $display("RESULT reset phase done");
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  int count;
  int per_mille;

  initial begin
    if (!$value$plusargs("count=%d", count)) count = 20;
    debug = $test$plusargs("debug");
    quiet_exact = $test$plusargs("quiet_exact");
    if (!$value$plusargs("per_mille=%d", per_mille)) per_mille = 150;
    timeout          = 16'd2500;
    retry_limit      = 4'd3;
    // The latest answer the bound allows: 30 waits after the indication
    answer_delay_max = 30;
    next_id          = 32'h100;
    for (int s = 0; s < SIDES; s++) begin
      rst_n[s] = 1'b0;
      rx_clk[s] = 1'b0;
      rx_data[s] = 1'b0;
      wire_idle[s] = 100;
      mon_last[s] = -1000;
      for (int k = 0; k < KINDS; k++) begin
        req_valid[s][k]   = 1'b0;
        req_payload[s][k] = '0;
        ans_valid[s][k]   = 1'b0;
        ans_payload[s][k] = '0;
      end
    end
    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < KINDS; k++) begin
        automatic int ss = s;
        automatic int kk = k;
        fork
          responder(ss, kk);
          traffic(ss, kk);
        join_none
      end
    end
    repeat (5) @(posedge clk);
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    repeat (QUIET_CYCLES + 10) @(posedge clk);

    phase_clean(count);
    phase_corrupt(count, per_mille);
    phase_give_up();
    phase_cache();
    phase_priority();
    phase_stale(8);
    phase_reset(count / 2);

    for (int s = 0; s < SIDES; s++) begin
      for (int k = 0; k < KINDS; k++) begin
        $display("RESULT side %0d kind %0d completed=%0d failed=%0d executed=%0d", s, k,
                 completed[s][k], failures[s][k], executed[s][k]);
        `CHECK(completed[s][k] > count, "too few completed requests");
      end
    end
    $display("RESULT frames A=%0d B=%0d checks=%0d", frames[0], frames[1], check_count);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", error_count);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule

`undef CHECK
