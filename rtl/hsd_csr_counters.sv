// ============================================================================
// hsd_csr_counters.sv : event counters and eye-copy move counters
// ============================================================================

module hsd_csr_counters
  import hsd_pkg::*;
  import hsd_csr_pkg::*;
#(
    parameter  int unsigned NUM_MODULES   = 1,
    localparam int unsigned UNACK_COUNT_W = $clog2(NUM_MODULES * REPLAY_FLITS + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  csr_evt_t                      i_evt,
    input  logic                          i_unacked_valid,
    input  logic      [UNACK_COUNT_W-1:0] i_unacked_count,
    input  phy_mask_t [  NUM_MODULES-1:0] i_move_done,
    input  phy_mask_t [  NUM_MODULES-1:0] i_move_fail,
    input  fec_cnt_t  [  NUM_MODULES-1:0] i_fec_cnt,
    // Only the kind, the index and the read strobe are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_req_t                      i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output csr_evt_t                      o_evt,
    output data_t                         o_rdata
);

  localparam int unsigned NUM_LANES = NUM_MODULES * NUM_PHY_LANES;
  localparam int unsigned NUM_HIGH_COUNTERS = (NUM_MODULES - 1) * NUM_PHY_LANES;
  localparam int unsigned NUM_ALL_COUNTERS = NUM_COUNTERS + NUM_HIGH_COUNTERS;
  localparam int unsigned INC_W = UNACK_COUNT_W;
  localparam int unsigned MOVE_W = APB_DATA_W / 2;
  localparam int unsigned NUM_MSG_CLASSES = 4;

  typedef logic [INC_W-1:0] inc_t;
  typedef logic [APB_DATA_W-1:0] count_t;
  typedef logic [MOVE_W-1:0] move_t;

  // ==========================================================================
  // Clear on read
  // ==========================================================================

  // Module 1's FEC lane counters follow the others in one array
  logic [NUM_ALL_COUNTERS-1:0] count_clear;
  logic [       NUM_LANES-1:0] move_clear;

  // A read clears its counter at the end of the execute cycle
  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      count_clear[i] = i_req.exec_read && (i_req.kind == R_COUNTER) && (int'(i_req.index) == i);
    end
    for (int i = NUM_COUNTERS; i < NUM_ALL_COUNTERS; i++) begin
      count_clear[i] = i_req.exec_read && (i_req.kind == R_FEC_LANE_HIGH)
                    && (int'(i_req.index) == i - NUM_COUNTERS);
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      move_clear[l] = i_req.exec_read && (i_req.kind == R_LANE_MOVE) && (int'(i_req.index) == l);
    end
  end

  // ==========================================================================
  // Event capture
  // ==========================================================================

  function automatic inc_t count_ones(input logic [2*NUM_MSG_CLASSES-1:0] bits);
    inc_t total;
    total = '0;
    for (int b = 0; b < 2 * NUM_MSG_CLASSES; b++) total = total + inc_t'(bits[b]);
    return total;
  endfunction

  csr_evt_t                     evt_r;
  logic                         unacked_valid_r;
  logic     [UNACK_COUNT_W-1:0] unacked_count_r;
  logic     [    NUM_LANES-1:0] move_done_r;
  logic     [    NUM_LANES-1:0] move_fail_r;
  inc_t                         msg_total_r;
  inc_t                         stream_total_r;
  fec_cnt_t [  NUM_MODULES-1:0] fec_module_r;
  fec_cnt_t                     fec_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r           <= '0;
      unacked_valid_r <= 1'b0;
      move_done_r     <= '0;
      move_fail_r     <= '0;
      msg_total_r     <= '0;
      stream_total_r  <= '0;
      fec_module_r    <= '0;
    end else begin
      evt_r           <= i_evt;
      unacked_valid_r <= i_unacked_valid;
      move_done_r     <= i_move_done;
      move_fail_r     <= i_move_fail;
      msg_total_r     <= count_ones({i_evt.msg_rx_discard, i_evt.msg_tx_discard});
      stream_total_r  <= inc_t'(i_evt.stream_tx_discard) + inc_t'(i_evt.stream_rx_discard);
      fec_module_r    <= i_fec_cnt;
    end
  end

  assign fec_cnt_r = fec_module_r[0];

  always_ff @(posedge i_clk) begin
    if (i_unacked_valid) unacked_count_r <= i_unacked_count;
  end

  assign o_evt = evt_r;

  // ==========================================================================
  // Increments
  // ==========================================================================

  inc_t [NUM_ALL_COUNTERS-1:0] cnt_inc;

  // The discard totals are summed ahead of the capture register, because
  // summing them here would put the ones count in front of the 32-bit add.
  always_comb begin
    cnt_inc     = '0;

    // Link, replay and sideband events
    cnt_inc[0]  = inc_t'(evt_r.crc_err);
    cnt_inc[1]  = inc_t'(evt_r.proto_err);
    cnt_inc[2]  = inc_t'(evt_r.marker_miss);
    cnt_inc[3]  = inc_t'(evt_r.nak_sent);
    cnt_inc[4]  = inc_t'(evt_r.nak_rcvd);
    cnt_inc[5]  = inc_t'(evt_r.replay);
    cnt_inc[6]  = inc_t'(evt_r.replay_timeout);
    cnt_inc[7]  = inc_t'(evt_r.retrain);
    cnt_inc[8]  = inc_t'(evt_r.train_fail);
    cnt_inc[9]  = inc_t'(evt_r.link_down);
    cnt_inc[10] = inc_t'(evt_r.sb_crc_err);
    cnt_inc[11] = inc_t'(evt_r.sb_retry);
    cnt_inc[12] = inc_t'(evt_r.sb_give_up);
    cnt_inc[13] = inc_t'(evt_r.axi_discard);

    // Discard totals
    cnt_inc[14] = msg_total_r;
    cnt_inc[15] = stream_total_r;

    // Selective replay
    cnt_inc[16] = inc_t'(evt_r.sel_nak_sent);
    cnt_inc[17] = inc_t'(evt_r.sel_nak_rcvd);
    cnt_inc[18] = inc_t'(evt_r.retransmit);
    cnt_inc[19] = inc_t'(evt_r.fallback);
    cnt_inc[20] = unacked_valid_r ? unacked_count_r : '0;

    // Discards per class
    for (int c = 0; c < NUM_MSG_CLASSES; c++) begin
      cnt_inc[21+c] = inc_t'(evt_r.msg_tx_discard[c]);
      cnt_inc[25+c] = inc_t'(evt_r.msg_rx_discard[c]);
    end
    cnt_inc[29] = inc_t'(evt_r.stream_tx_discard);
    cnt_inc[30] = inc_t'(evt_r.stream_rx_discard);

    // Low-power idle
    cnt_inc[31] = inc_t'(evt_r.pm_entry);
    cnt_inc[32] = inc_t'(evt_r.pm_exit);
    cnt_inc[33] = inc_t'(evt_r.pm_refresh);
    cnt_inc[34] = inc_t'(evt_r.pm_false_wake);
    cnt_inc[35] = inc_t'(evt_r.pm_exit_fail);
    cnt_inc[36] = inc_t'(evt_r.pm_tx_idle);

    // Lane FEC
    cnt_inc[FEC_COUNTER_BASE] = inc_t'(fec_cnt_r.corrected);
    cnt_inc[FEC_COUNTER_BASE+1] = inc_t'(fec_cnt_r.uncorrectable);
    for (int p = 0; p < NUM_PHY_LANES; p++) begin
      cnt_inc[FEC_COUNTER_BASE+2+p] = inc_t'(fec_cnt_r.lane[p]);
    end

    // Module 1 of the bonded build
    for (int m = 1; m < NUM_MODULES; m++) begin
      cnt_inc[FEC_COUNTER_BASE] = cnt_inc[FEC_COUNTER_BASE] + inc_t'(fec_module_r[m].corrected);
      cnt_inc[FEC_COUNTER_BASE+1] = cnt_inc[FEC_COUNTER_BASE+1] + inc_t'(fec_module_r[m].uncorrectable);
    end
    for (int i = NUM_COUNTERS; i < NUM_ALL_COUNTERS; i++) begin
      cnt_inc[i] = inc_t'(fec_module_r[1+(i-NUM_COUNTERS)/NUM_PHY_LANES].lane[(i-NUM_COUNTERS)%NUM_PHY_LANES]);
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================

  // Events that arrive with the clearing read are kept as the new count. An
  // increment is narrower than a count, so the count saturates only when its
  // upper bits are all ones and the add of its lower bits carries out. The
  // saturation select thus waits for the short low add and a wide AND, not
  // for the carry through all 32 bits.
  count_t [NUM_ALL_COUNTERS-1:0] cnt_r;
  count_t [NUM_ALL_COUNTERS-1:0] cnt_nxt;

  always_comb begin
    for (int i = 0; i < NUM_ALL_COUNTERS; i++) begin
      logic [INC_W:0] low_sum;
      logic [APB_DATA_W-INC_W-1:0] high_sum;
      logic full;
      low_sum = {1'b0, cnt_r[i][INC_W-1:0]} + {1'b0, cnt_inc[i]};
      high_sum = cnt_r[i][APB_DATA_W-1:INC_W] + (APB_DATA_W - INC_W)'(low_sum[INC_W]);
      full = (&cnt_r[i][APB_DATA_W-1:INC_W]) && low_sum[INC_W];
      if (count_clear[i]) cnt_nxt[i] = count_t'(cnt_inc[i]);
      else if (full) cnt_nxt[i] = '1;
      else cnt_nxt[i] = {high_sum, low_sum[INC_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cnt_r <= '0;
    else cnt_r <= cnt_nxt;
  end


  // ==========================================================================
  // Eye-copy move counters
  // ==========================================================================

  move_t [NUM_LANES-1:0] moves_r;
  move_t [NUM_LANES-1:0] moves_nxt;
  move_t [NUM_LANES-1:0] fails_r;
  move_t [NUM_LANES-1:0] fails_nxt;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      moves_nxt[l] = moves_r[l];
      fails_nxt[l] = fails_r[l];
      if (move_clear[l]) begin
        moves_nxt[l] = move_t'(move_done_r[l]);
        fails_nxt[l] = move_t'(move_fail_r[l]);
      end else begin
        if (move_done_r[l] && (moves_r[l] != '1)) moves_nxt[l] = moves_r[l] + 1'b1;
        if (move_fail_r[l] && (fails_r[l] != '1)) fails_nxt[l] = fails_r[l] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moves_r <= '0;
      fails_r <= '0;
    end else begin
      moves_r <= moves_nxt;
      fails_r <= fails_nxt;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  data_t count_word;
  data_t high_word;
  data_t move_word;

  // Indices past the last counter or lane of the build read zero
  always_comb begin
    count_word = '0;
    high_word  = '0;
    move_word  = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (i_req.index == index_t'(i)) count_word = cnt_r[i];
    end
    for (int i = NUM_COUNTERS; i < NUM_ALL_COUNTERS; i++) begin
      if (i_req.index == index_t'(i - NUM_COUNTERS)) high_word = cnt_r[i];
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_req.index == index_t'(l)) move_word = {fails_r[l], moves_r[l]};
    end
  end

  always_comb begin
    unique case (i_req.kind)
      R_COUNTER:       o_rdata = count_word;
      R_FEC_LANE_HIGH: o_rdata = high_word;
      R_LANE_MOVE:     o_rdata = move_word;
      default:         o_rdata = '0;
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_unacked_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_unacked_valid |-> (i_unacked_count <= UNACK_COUNT_W'(NUM_MODULES * REPLAY_FLITS)))
  else $error("hsd_csr_counters: unacknowledged count above the replay window");
  a_one_clear :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(
      {count_clear, move_clear}
  ))
  else $error("hsd_csr_counters: more than one register cleared in a cycle");

  for (genvar i = 0; i < NUM_ALL_COUNTERS; i++) begin : g_count_check
    a_count_grows :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      !count_clear[i] |=> (cnt_r[i] >= $past(
        cnt_r[i]
    )))
    else $error("hsd_csr_counters: counter %0d fell without a read", i);
  end
`endif

endmodule
