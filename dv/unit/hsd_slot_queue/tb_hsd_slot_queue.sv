// ============================================================================
// tb_hsd_slot_queue.sv : slot queue testbench with queue model
// ============================================================================

module tb_hsd_slot_queue;
  import hsd_pkg::*;

  localparam int unsigned DEPTH = 32;
  localparam int unsigned WATCHDOG = 200_000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic         clk = 1'b0;
  logic         rst_n;
  logic         clear;
  logic         wr_valid;
  logic   [2:0] wr_count;
  chunk_t       wr_slots;
  logic   [3:0] wr_end;
  logic         wr_ready;
  logic         chunk_valid;
  logic         chunk_more;
  logic   [2:0] chunk_count;
  chunk_t       chunk_slots;
  logic         chunk_take;
  logic         chunk_short;

  always #5 clk = !clk;

  hsd_slot_queue #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_clear      (clear),
      .i_wr_valid   (wr_valid),
      .i_wr_count   (wr_count),
      .i_wr_slots   (wr_slots),
      .i_wr_end     (wr_end),
      .o_wr_ready   (wr_ready),
      .o_chunk_valid(chunk_valid),
      .o_chunk_more (chunk_more),
      .o_chunk_count(chunk_count),
      .o_chunk_slots(chunk_slots),
      .i_chunk_take (chunk_take),
      .i_chunk_short(chunk_short)
  );

  // ==========================================================================
  // Test settings
  // ==========================================================================

  int unsigned     cycles = 20_000;
  int unsigned     wr_pct = 70;
  int unsigned     take_pct = 70;
  int unsigned     short_pct = 25;
  int unsigned     max_pkt = 12;
  int unsigned     clear_pct10 = 0;
  int unsigned     reset_pct10 = 0;
  bit              full_rate = 1'b0;

  int unsigned     errors = 0;
  int unsigned     checks = 0;
  longint unsigned cycle = 0;

  // ==========================================================================
  // Slot encoding and packet source
  // ==========================================================================

  // Slot: packet id, index and length in the top bits, a hash below
  function automatic slot_t make_slot(int unsigned id, int unsigned idx, int unsigned len);
    slot_t s;
    s[127:96] = id;
    s[95:80]  = 16'(idx);
    s[79:64]  = 16'(len);
    s[63:32]  = id * 32'h9E37_79B9 ^ idx;
    s[31:0]   = ~(id + idx * 32'h85EB_CA6B);
    return s;
  endfunction

  function automatic bit slot_is_end(slot_t s);
    return s[95:80] == s[79:64] - 16'd1;
  endfunction

  slot_t       src_slot    [$];
  bit          src_end     [$];
  int unsigned next_id = 1;

  task automatic new_packet();
    int unsigned len;
    len = 1 + ($urandom % max_pkt);
    if ($urandom % 4 == 0) len = 1;
    for (int unsigned i = 0; i < len; i++) begin
      src_slot.push_back(make_slot(next_id, i, len));
      src_end.push_back(i == len - 1);
    end
    next_id++;
  endtask

  // Dropping the rest of a packet models the writer's own flush
  task automatic flush_source();
    src_slot.delete();
    src_end.delete();
  endtask

  // ==========================================================================
  // Queue model
  // ==========================================================================

  slot_t model_slot  [$];
  bit    model_end   [$];
  bit    model_ready;

  function automatic int unsigned model_offer();
    int unsigned n;
    n = model_slot.size();
    if (n >= 4) return 4;
    for (int m = int'(n); m >= 1; m--) begin
      if (model_end[m-1]) return m;
    end
    return 0;
  endfunction

  function automatic bit model_more();
    int unsigned n;
    if (model_offer() != 4) return 1'b0;
    n = model_slot.size();
    if (n >= 8) return 1'b1;
    for (int unsigned k = 4; k < n; k++) begin
      if (model_end[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Consumer check, independent of the model
  // ==========================================================================

  int unsigned     rx_id = 0;
  int unsigned     rx_idx = 0;
  int unsigned     rx_len = 0;
  bit              rx_in_pkt = 1'b0;
  bit              rx_fresh = 1'b1;
  longint unsigned rx_slots = 0;
  longint unsigned rx_pkts = 0;

  task automatic consume(slot_t s);
    int unsigned id;
    int unsigned idx;
    int unsigned len;
    id  = s[127:96];
    idx = 32'(s[95:80]);
    len = 32'(s[79:64]);
    checks++;
    if (s != make_slot(id, idx, len)) begin
      $error("cycle %0d: corrupt slot %h", cycle, s);
      errors++;
    end else if (rx_in_pkt) begin
      if (id != rx_id || idx != rx_idx + 1) begin
        $error("cycle %0d: expected packet %0d slot %0d, got packet %0d slot %0d", cycle, rx_id,
               rx_idx + 1, id, idx);
        errors++;
      end
    end else begin
      if (idx != 0 || (!rx_fresh && id != rx_id + 1)) begin
        $error("cycle %0d: expected head of packet %0d, got packet %0d slot %0d", cycle, rx_id + 1,
               id, idx);
        errors++;
      end
    end
    rx_id     = id;
    rx_idx    = idx;
    rx_len    = len;
    rx_in_pkt = !slot_is_end(s);
    rx_fresh  = 1'b0;
    rx_slots++;
    if (!rx_in_pkt) rx_pkts++;
  endtask

  // ==========================================================================
  // Output check and stimulus, at the falling edge
  // ==========================================================================

  bit          in_reset = 1'b1;
  bit          last_more = 1'b0;
  bit          last_take = 1'b0;
  int unsigned full_run = 0;
  int unsigned best_run = 0;

  task automatic check_outputs();
    int unsigned offer;
    offer = model_offer();
    checks++;
    if (chunk_count != 3'(offer)) begin
      $error("cycle %0d: chunk_count %0d, model %0d (present %0d)", cycle, chunk_count, offer,
             model_slot.size());
      errors++;
    end
    if (chunk_valid != (offer != 0)) begin
      $error("cycle %0d: chunk_valid %0b with count %0d", cycle, chunk_valid, offer);
      errors++;
    end
    if (chunk_more != model_more()) begin
      $error("cycle %0d: chunk_more %0b, model %0b", cycle, chunk_more, model_more());
      errors++;
    end
    if (wr_ready != model_ready) begin
      $error("cycle %0d: wr_ready %0b, model %0b", cycle, wr_ready, model_ready);
      errors++;
    end
    for (int unsigned j = 0; j < 4; j++) begin
      slot_t expected;
      expected = (j < offer) ? model_slot[j] : NOP_SLOT;
      if (chunk_slots[j] !== expected) begin
        $error("cycle %0d: chunk slot %0d is %h, model %h", cycle, j, chunk_slots[j], expected);
        errors++;
      end
    end

    // Padding only after a packet end
    if (chunk_valid && chunk_count < 3'd4 && !slot_is_end(chunk_slots[chunk_count-1])) begin
      $error("cycle %0d: partial chunk ends inside a packet", cycle);
      errors++;
    end

    // A take of a chunk with more set leaves a chunk behind
    if (last_take && last_more && !chunk_valid) begin
      $error("cycle %0d: chunk_more was set but no chunk followed", cycle);
      errors++;
    end
  endtask

  task automatic drive();
    int unsigned n;
    wr_valid    = 1'b0;
    wr_count    = 3'd0;
    wr_slots    = '0;
    wr_end      = '0;
    chunk_take  = 1'b0;
    chunk_short = 1'b0;
    clear       = 1'b0;
    if (in_reset) return;

    // Occasional flush under traffic
    if (clear_pct10 != 0 && ($urandom % 1000) < clear_pct10) begin
      clear = 1'b1;
      return;
    end

    // Write of 1 to 4 slots, possibly across a packet boundary
    if (full_rate || ($urandom % 100) < wr_pct) begin
      n = full_rate ? 4 : 1 + ($urandom % 4);
      while (src_slot.size() < n) new_packet();
      wr_valid = 1'b1;
      wr_count = 3'(n);
      for (int unsigned k = 0; k < n; k++) begin
        wr_slots[k] = src_slot[k];
        wr_end[k]   = src_end[k];
      end
    end

    // Take, short on a quarter of them
    if (chunk_valid && (full_rate || ($urandom % 100) < take_pct)) begin
      chunk_take  = 1'b1;
      chunk_short = !full_rate && (($urandom % 100) < short_pct);
    end
  endtask

  // ==========================================================================
  // Model update, at the rising edge
  // ==========================================================================

  task automatic update_model();
    int unsigned consumed;

    if (!rst_n || clear) begin
      model_slot.delete();
      model_end.delete();
      model_ready = 1'b0;
      flush_source();
      rx_in_pkt = 1'b0;
      rx_fresh  = 1'b1;
      return;
    end

    // Take first, from the offered chunk
    if (chunk_take) begin
      consumed = model_offer();
      if (chunk_short && consumed == 4) consumed = 3;
      for (int unsigned k = 0; k < consumed; k++) begin
        consume(model_slot.pop_front());
        void'(model_end.pop_front());
      end
    end

    // Write when ready
    if (wr_valid && model_ready) begin
      for (int unsigned k = 0; k < wr_count; k++) begin
        model_slot.push_back(src_slot.pop_front());
        model_end.push_back(src_end.pop_front());
      end
    end

    model_ready = (model_slot.size() <= DEPTH - 4);
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > longint'(WATCHDOG)) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    last_more = chunk_more;
    last_take = chunk_take;
    update_model();
  end

  task automatic step();
    check_outputs();
    if (full_rate) begin
      if (chunk_count == 3'd4) full_run++;
      else full_run = 0;
      if (full_run > best_run) best_run = full_run;
    end
    drive();
  endtask

  // Reset under traffic, with an access offered in the first cycle after it
  task automatic do_reset(int unsigned length);
    in_reset = 1'b1;
    rst_n    = 1'b0;
    drive();
    repeat (length) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    step();
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("wr_pct=%d", wr_pct));
    void'($value$plusargs("take_pct=%d", take_pct));
    void'($value$plusargs("short_pct=%d", short_pct));
    void'($value$plusargs("max_pkt=%d", max_pkt));
    void'($value$plusargs("clear_per_mille=%d", clear_pct10));
    void'($value$plusargs("reset_per_mille=%d", reset_pct10));
    full_rate   = $test$plusargs("full_rate");

    rst_n       = 1'b0;
    clear       = 1'b0;
    wr_valid    = 1'b0;
    chunk_take  = 1'b0;
    chunk_short = 1'b0;
    model_ready = 1'b0;
    @(negedge clk);
    do_reset(4);

    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (reset_pct10 != 0 && ($urandom % 1000) < reset_pct10) do_reset(1 + $urandom % 3);
      else step();
    end

    // Drain
    full_rate = 1'b0;
    wr_pct    = 0;
    take_pct  = 100;
    repeat (4 * DEPTH) begin
      @(negedge clk);
      step();
    end

    if ($test$plusargs("full_rate") && best_run < cycles - 8) begin
      $error("full-rate run of %0d cycles, expected at least %0d", best_run, cycles - 8);
      errors++;
    end
    $display("RESULT slots %0d packets %0d checks %0d best full run %0d", rx_slots, rx_pkts,
             checks, best_run);
    if (errors == 0 && checks > 0 && rx_slots > 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
