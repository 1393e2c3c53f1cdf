// ============================================================================
// tb_hsd_dll_ctl_move.sv : move starts around a retrain request
// ============================================================================

module tb_hsd_dll_ctl_move;
  import hsd_pkg::*;
  import hsd_dll_ctl_pkg::*;

  localparam int unsigned WATCHDOG = 100_000;
  localparam int unsigned START_DELAY = 3;
  localparam int unsigned UPDATE_CYCLES = 6;
  localparam int MAX_OFFSET = 8;
  localparam int unsigned WATCH_CYCLES = 40;
  localparam int unsigned ROOM_FAIL_CYCLES = 2;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic          clk = 1'b0;
  logic          rst_n;
  phy_words_t    rx_word;
  phy_mask_t     rx_valid;
  phy_words_t    mon_word;
  logic          track_en;
  logic          sweep_start;
  logic          idle;
  phy_mask_t     lane_retrain;
  phy_mask_t     due;
  phy_mask_t     due_down;
  phy_distance_t distance;
  phy_cal_t      cal;
  phy_mask_t     room_down;
  phy_mask_t     room_up;
  phy_mask_t     sel;
  move_cmd_t     cmd;
  logic          retrain_req;
  logic          retrain_move;
  phy_mask_t     done;
  phy_mask_t     fail;
  logic          active;
  lane_idx_t     lane;
  logic          down;
  logic          to_mon;
  logic          to_data;
  logic          commit;

  always #5 clk = !clk;

  hsd_dll_ctl_move u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_word     (rx_word),
      .i_rx_valid    (rx_valid),
      .i_mon_word    (mon_word),
      .i_min_width   (code_t'(8)),
      .i_limit       (limit_t'(0)),
      .i_track_en    (track_en),
      .i_sweep_start (sweep_start),
      .i_due_clear   (!track_en || sweep_start),
      .i_idle        (idle),
      .i_lane_retrain(lane_retrain),
      .i_due         (due),
      .i_due_down    (due_down),
      .i_distance    (distance),
      .i_cal         (cal),
      .i_room_down   (room_down),
      .i_room_up     (room_up),
      .o_sel         (sel),
      .o_cmd         (cmd),
      .o_retrain_req (retrain_req),
      .o_retrain_move(retrain_move),
      .o_done        (done),
      .o_fail        (fail),
      .o_active      (active),
      .o_lane        (lane),
      .o_down        (down),
      .o_to_mon      (to_mon),
      .o_to_data     (to_data),
      .o_commit      (commit)
  );

  // ==========================================================================
  // Cycle counter and lane model
  // ==========================================================================
  // Inputs are driven and outputs read at the falling edge, so a value set
  // in cycle n is sampled at the rising edge that ends it. A lane's due flag
  // falls in the cycle after its move selects it, as in the lane.

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  bit          active_last;
  int unsigned starts;
  int unsigned last_start;
  int unsigned requests;
  int unsigned move_requests;
  int unsigned last_request;

  always @(posedge clk) cycle++;

  function automatic void fail_check(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  task automatic step();
    @(negedge clk);
    due &= ~sel;
    rx_word  = '0;
    mon_word = '0;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      rx_word[p]  = $urandom();
      mon_word[p] = $urandom();
    end
    if (active && !active_last) begin
      starts++;
      last_start = cycle;
    end
    if (retrain_req) begin
      requests++;
      last_request = cycle;
      if (retrain_move) move_requests++;
    end
    active_last = active;
  endtask

  task automatic run(input int unsigned n);
    repeat (n) step();
  endtask

  // Tracking off for one cycle clears every due flag and ends any move
  task automatic stop_tracking();
    track_en = 1'b0;
    due      = '0;
    step();
    track_en = 1'b1;
    run(4);
    checks++;
    if (active) fail_check("move still active after tracking stopped");
  endtask

  task automatic make_due(input int p, input bit move_down_flag, input int lane_distance);
    due[p]      = 1'b1;
    due_down[p] = move_down_flag;
    distance[p] = distance_t'(lane_distance);
  endtask

  // The due flags change only in an update, which the move unit sees as
  // i_idle low. As in a tracking update, a flag takes effect two cycles
  // before the last occupied cycle. Returns the first free cycle.
  task automatic update_due(input int p, input bit move_down_flag, input int lane_distance,
                            output int unsigned free_cycle);
    idle = 1'b0;
    run(UPDATE_CYCLES - 3);
    make_due(p, move_down_flag, lane_distance);
    run(3);
    idle       = 1'b1;
    free_cycle = cycle;
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // No request: the move starts three cycles after the update ends
  task automatic case_plain(input int p);
    int unsigned free_cycle;
    int unsigned first;
    first = starts;
    step();
    update_due(p, p % 2, 1, free_cycle);
    run(START_DELAY + 5);
    checks += 3;
    if (starts != first + 1) begin
      fail_check($sformatf("lane %0d: %0d moves started, 1 expected", p, starts - first));
    end else if (last_start != free_cycle + START_DELAY) begin
      fail_check($sformatf(
                 "lane %0d: move started in cycle %0d, expected %0d",
                 p,
                 last_start,
                 free_cycle + START_DELAY
                 ));
    end
    if (lane != lane_idx_t'(p) || down != 1'(p % 2)) fail_check("wrong lane or direction moved");
    if (requests != 0) fail_check("retrain request without a cause");
    stop_tracking();
  endtask

  // The move would start offset cycles after the retrain request, which
  // another lane makes. A move that started before the request runs on until
  // tracking stops, and no move starts in the cycle of the request or later.
  task automatic case_offset(input int offset, input int p);
    int unsigned update_first;
    int unsigned update_last;
    int unsigned start_cycle;
    int unsigned request_cycle;
    int unsigned watch_end;
    int unsigned first;
    int          other;
    bit          expect_start;
    first         = starts;
    requests      = 0;
    move_requests = 0;
    other         = (p + 9) % NUM_PHY_LANES;
    update_first  = cycle + 1 + 2 * MAX_OFFSET;
    update_last   = update_first + UPDATE_CYCLES - 1;
    start_cycle   = update_last + 1 + START_DELAY;
    request_cycle = start_cycle - offset;
    expect_start  = offset < 0;
    watch_end     = ((request_cycle > start_cycle) ? request_cycle : start_cycle) + WATCH_CYCLES;
    while (cycle + 1 < watch_end) begin
      step();
      idle = !(cycle >= update_first && cycle <= update_last);
      if (cycle == update_last - 2) make_due(p, p % 2, 1);
      lane_retrain = (cycle + 1 == request_cycle) ? (phy_mask_t'(1) << other) : '0;
      if (expect_start && cycle > start_cycle) begin
        checks++;
        if (!active) fail_check($sformatf("offset %0d: move cut by the retrain request", offset));
      end
    end
    step();
    lane_retrain = '0;
    checks += 3;
    if (requests != 1 || last_request != request_cycle) begin
      fail_check($sformatf(
                 "offset %0d: %0d requests, last in cycle %0d, one in %0d expected",
                 offset,
                 requests,
                 last_request,
                 request_cycle
                 ));
    end
    if (expect_start) begin
      if (starts != first + 1 || last_start != start_cycle) begin
        fail_check($sformatf(
                   "offset %0d: %0d moves, last start %0d, one in %0d expected",
                   offset,
                   starts - first,
                   last_start,
                   start_cycle
                   ));
      end
    end else if (starts != first) begin
      fail_check($sformatf(
                 "offset %0d: move started in cycle %0d after the request of cycle %0d",
                 offset,
                 last_start,
                 request_cycle
                 ));
    end
    if (done != '0 || fail != '0)
      fail_check($sformatf("offset %0d: move outcome reported", offset));
    stop_tracking();
    checks++;
    if (requests != 1 || move_requests != 0) begin
      fail_check(
          $sformatf(
          "offset %0d: %0d requests in all, %0d for a failed move", offset, requests, move_requests
          ));
    end
    requests = 0;
  endtask

  // A move without room fails and requests a retrain, and the next due lane
  // waits for tracking to stop
  task automatic case_failed_move(input int p, input int q);
    int unsigned free_cycle;
    int unsigned first;
    first         = starts;
    requests      = 0;
    move_requests = 0;
    room_down     = '0;
    room_up       = '0;
    step();
    idle = 1'b0;
    make_due(q, 1'b1, 2);
    update_due(p, 1'b0, 1, free_cycle);
    run(START_DELAY + ROOM_FAIL_CYCLES + 3 + WATCH_CYCLES);
    checks += 4;
    if (starts != first + 1 || last_start != free_cycle + START_DELAY) begin
      fail_check($sformatf(
                 "%0d moves after a failed move, last start %0d", starts - first, last_start));
    end
    if (requests != 1 || last_request != free_cycle + START_DELAY + ROOM_FAIL_CYCLES + 1) begin
      fail_check($sformatf(
                 "%0d requests after a failed move, last in cycle %0d", requests, last_request));
    end
    if (move_requests != 1) fail_check("request of the failed move without its cause");
    if (!due[q]) fail_check("waiting lane lost its due flag");
    room_down = '1;
    room_up   = '1;
    stop_tracking();

    // The bar ends with tracking off
    requests = 0;
    case_plain(q);
  endtask

  initial begin
    int order[2*MAX_OFFSET+1];
    errors        = 0;
    checks        = 0;
    cycle         = 0;
    starts        = 0;
    requests      = 0;
    move_requests = 0;
    active_last   = 1'b0;
    rst_n         = 1'b0;
    track_en      = 1'b0;
    sweep_start   = 1'b0;
    idle          = 1'b1;
    lane_retrain  = '0;
    due           = '0;
    due_down      = '0;
    distance      = '0;
    rx_valid      = '1;
    room_down     = '1;
    room_up       = '1;
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      cal[p].data_code   = code_t'((p % 2) ? 90 : 38);
      cal[p].mon_lo      = code_t'((p % 2) ? 70 : 18);
      cal[p].mon_hi      = code_t'((p % 2) ? 110 : 58);
      cal[p].cal_data_lo = cal[p].mon_lo;
      cal[p].cal_data_hi = cal[p].mon_hi;
      cal[p].cal_mon_lo  = cal[p].mon_lo;
      cal[p].cal_mon_hi  = cal[p].mon_hi;
    end
    run(4);
    rst_n = 1'b1;
    step();
    track_en = 1'b1;
    run(4);

    case_plain(3);
    foreach (order[i]) order[i] = i - MAX_OFFSET;
    order.shuffle();
    foreach (order[i]) begin
      $display("cycle %0d: move start %0d cycles from the retrain request", cycle, order[i]);
      case_offset(order[i], i % NUM_PHY_LANES);
    end
    case_failed_move(5, 12);

    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
