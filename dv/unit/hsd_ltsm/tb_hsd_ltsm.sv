// ============================================================================
// tb_hsd_ltsm.sv : two training state machines over real sidebands
// ============================================================================

// The message is only formatted when the check fails
`define CHECK(cond, text) \
  begin \
    check_count++; \
    if (!(cond)) fail(text); \
  end

// One-cycle pulse on a testbench-driven input
`define PULSE(sig) \
  begin \
    sig <= 1'b1; \
    @(posedge clk); \
    sig <= 1'b0; \
  end

module tb_hsd_ltsm;
  import hsd_pkg::*;

  localparam int SIDES = 2;
  localparam int SWEEP_CYCLES = NUM_CODES * (8 + 128);
  localparam int ALIGN_CYCLES = 4 * TBLOCK_WORDS + 40;
  localparam int FRAME_CYCLES = 60;
  localparam int WATCHDOG = 3_000_000;

  int unsigned error_count;
  int unsigned check_count;
  int          cycle;

  function automatic void fail(input string text);
    error_count++;
    $error("%0t: %s", $time, text);
  endfunction

  // --------------------------------------------------------------------------
  // Clock, reset and connections
  // --------------------------------------------------------------------------
  logic                 clk;
  logic                 rst_n            [SIDES];
  logic                 sb_tx_clk        [SIDES];
  logic                 sb_tx_data       [SIDES];
  logic                 sb_rx_clk        [SIDES];
  logic                 sb_rx_data       [SIDES];

  logic                 train_enable;
  logic                 sw_retrain       [SIDES];
  logic           [3:0] retrain_limit;
  phy_mask_t            clk_good         [SIDES];
  phy_mask_t            rx_valid         [SIDES];

  logic                 treq_valid       [SIDES];
  sb_payload_t          treq_payload     [SIDES];
  logic                 treq_ready       [SIDES];
  logic                 trsp_valid       [SIDES];
  sb_payload_t          trsp_payload     [SIDES];
  logic                 treq_fail        [SIDES];
  logic                 tind_valid       [SIDES];
  sb_payload_t          tind_payload     [SIDES];
  logic                 tind_hello       [SIDES];
  logic                 tind_rsp_valid   [SIDES];
  sb_payload_t          tind_rsp_payload [SIDES];
  logic                 rreq_fail        [SIDES];

  phy_mask_t            dll_lane_enable  [SIDES];
  logic                 dll_sweep_start  [SIDES];
  logic                 dll_sweep_done   [SIDES];
  phy_mask_t            dll_lane_pass    [SIDES];
  logic                 dll_track_en     [SIDES];
  logic                 dll_retrain_req  [SIDES];
  logic                 align_search     [SIDES];
  phy_mask_t            align_lane_enable[SIDES];
  logic                 align_done       [SIDES];
  phy_mask_t            align_lane_ok    [SIDES];
  logic                 map_load         [SIDES];
  phy_mask_t            map_tx_good      [SIDES];
  phy_mask_t            map_rx_good      [SIDES];
  logic                 fec_request      [SIDES];
  logic                 map_tx_fec_req   [SIDES];
  logic                 map_rx_fec_req   [SIDES];
  logic                 map_tx_ok        [SIDES];
  logic                 map_rx_ok        [SIDES];
  logic                 map_tx_half      [SIDES];
  logic                 map_rx_half      [SIDES];
  tx_pattern_e          tx_pattern       [SIDES];
  logic                 rx_framed        [SIDES];
  logic                 rx_lost_lock     [SIDES];
  logic                 rx_crc_burst     [SIDES];
  logic                 rp_timeout_burst [SIDES];
  logic                 rp_replay_all    [SIDES];
  logic                 pool_load        [SIDES];
  pool_vec_t            partner_pool     [SIDES];
  ltsm_state_e          state            [SIDES];
  logic                 link_active      [SIDES];
  logic                 link_up          [SIDES];
  logic                 link_clear       [SIDES];
  logic                 evt_link_up      [SIDES];
  logic                 evt_link_down    [SIDES];
  logic                 evt_retrain      [SIDES];
  logic                 evt_train_fail   [SIDES];
  logic                 evt_lane_fail    [SIDES];
  retrain_cause_e       retrain_cause    [SIDES];
  logic                 evt_sb_crc_err   [SIDES];
  logic                 evt_sb_retry     [SIDES];
  logic                 evt_sb_give_up   [SIDES];
  logic                 sel_enable       [SIDES];
  logic                 sel_mode         [SIDES];
  logic                 dll_retrain_move [SIDES];
  logic                 rx_release_busy  [SIDES];
  logic                 pm_enable        [SIDES];
  pm_exit_t             pm_exit_blocks   [SIDES];
  logic                 pm_retrain       [SIDES];
  logic                 partner_support  [SIDES];
  pm_exit_t             partner_blocks   [SIDES];

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    hsd_sb u_sb (
        .i_clk             (clk),
        .i_rst_n           (rst_n[s]),
        .o_sb_clk          (sb_tx_clk[s]),
        .o_sb_data         (sb_tx_data[s]),
        .i_sb_clk          (sb_rx_clk[s]),
        .i_sb_data         (sb_rx_data[s]),
        .i_timeout         (16'd4096),
        .i_retry_limit     (4'd8),
        .i_treq_valid      (treq_valid[s]),
        .i_treq_payload    (treq_payload[s]),
        .o_treq_ready      (treq_ready[s]),
        .o_trsp_valid      (trsp_valid[s]),
        .o_trsp_payload    (trsp_payload[s]),
        .o_treq_fail       (treq_fail[s]),
        .o_tind_valid      (tind_valid[s]),
        .o_tind_payload    (tind_payload[s]),
        .o_tind_hello      (tind_hello[s]),
        .i_tind_rsp_valid  (tind_rsp_valid[s]),
        .i_tind_rsp_payload(tind_rsp_payload[s]),
        .i_rreq_valid      (1'b0),
        .i_rreq_payload    ('0),
        .o_rreq_ready      (),
        .o_rrsp_valid      (),
        .o_rrsp_payload    (),
        .o_rreq_fail       (rreq_fail[s]),
        .o_rind_valid      (),
        .o_rind_payload    (),
        .i_rind_rsp_valid  (1'b0),
        .i_rind_rsp_payload('0),
        .o_evt_crc_err     (evt_sb_crc_err[s]),
        .o_evt_retry       (evt_sb_retry[s]),
        .o_evt_give_up     (evt_sb_give_up[s])
    );

    hsd_ltsm u_ltsm (
        .i_clk               (clk),
        .i_rst_n             (rst_n[s]),
        .i_train_enable      (train_enable),
        .i_sw_retrain        (sw_retrain[s]),
        .i_retrain_limit     (retrain_limit),
        .i_phy_clk_good      (clk_good[s]),
        .i_phy_rx_valid      (rx_valid[s]),
        .o_treq_valid        (treq_valid[s]),
        .o_treq_payload      (treq_payload[s]),
        .i_treq_ready        (treq_ready[s]),
        .i_trsp_valid        (trsp_valid[s]),
        .i_trsp_payload      (trsp_payload[s]),
        .i_treq_fail         (treq_fail[s]),
        .i_tind_valid        (tind_valid[s]),
        .i_tind_payload      (tind_payload[s]),
        .i_tind_hello        (tind_hello[s]),
        .o_tind_rsp_valid    (tind_rsp_valid[s]),
        .o_tind_rsp_payload  (tind_rsp_payload[s]),
        .i_rreq_fail         (rreq_fail[s]),
        .o_dll_lane_enable   (dll_lane_enable[s]),
        .o_dll_sweep_start   (dll_sweep_start[s]),
        .i_dll_sweep_done    (dll_sweep_done[s]),
        .i_dll_lane_pass     (dll_lane_pass[s]),
        .o_dll_track_en      (dll_track_en[s]),
        .i_dll_retrain_req   (dll_retrain_req[s]),
        .o_align_search      (align_search[s]),
        .o_align_lane_enable (align_lane_enable[s]),
        .i_align_done        (align_done[s]),
        .i_align_lane_ok     (align_lane_ok[s]),
        .o_map_load          (map_load[s]),
        .o_map_tx_good       (map_tx_good[s]),
        .o_map_rx_good       (map_rx_good[s]),
        .i_fec_request       (fec_request[s]),
        .o_map_tx_fec_request(map_tx_fec_req[s]),
        .o_map_rx_fec_request(map_rx_fec_req[s]),
        .i_map_tx_ok         (map_tx_ok[s]),
        .i_map_rx_ok         (map_rx_ok[s]),
        .i_map_tx_half       (map_tx_half[s]),
        .i_map_rx_half       (map_rx_half[s]),
        .o_tx_pattern        (tx_pattern[s]),
        .i_rx_framed         (rx_framed[s]),
        .i_rx_lost_lock      (rx_lost_lock[s]),
        .i_rx_crc_burst      (rx_crc_burst[s]),
        .i_rp_timeout_burst  (rp_timeout_burst[s]),
        .o_rp_replay_all     (rp_replay_all[s]),
        .o_pool_load         (pool_load[s]),
        .o_partner_pool      (partner_pool[s]),
        .o_state             (state[s]),
        .o_link_active       (link_active[s]),
        .o_link_up           (link_up[s]),
        .o_link_clear        (link_clear[s]),
        .o_evt_link_up       (evt_link_up[s]),
        .o_evt_link_down     (evt_link_down[s]),
        .o_evt_retrain       (evt_retrain[s]),
        .o_evt_train_fail    (evt_train_fail[s]),
        .o_evt_lane_fail     (evt_lane_fail[s]),
        .o_retrain_cause     (retrain_cause[s]),
        .i_sel_enable        (sel_enable[s]),
        .o_sel_mode          (sel_mode[s]),
        .i_dll_retrain_move  (dll_retrain_move[s]),
        .i_rx_release_busy   (rx_release_busy[s]),
        .i_pm_enable         (pm_enable[s]),
        .i_pm_exit_blocks    (pm_exit_blocks[s]),
        .i_pm_retrain        (pm_retrain[s]),
        .o_pm_partner_support(partner_support[s]),
        .o_pm_partner_blocks (partner_blocks[s])
    );
  end

  // --------------------------------------------------------------------------
  // Sideband wire, optionally flipping one bit in some frames
  // --------------------------------------------------------------------------
  int corrupt_per_mille;
  int wire_idle[SIDES];
  int wire_rises[SIDES];
  bit wire_prev[SIDES];
  bit frame_bad[SIDES];
  int frame_bit[SIDES];

  always @(posedge clk) begin
    for (int d = 0; d < SIDES; d++) begin
      bit c;
      bit x;
      c = sb_tx_clk[d];
      x = sb_tx_data[d];
      if (c && !wire_prev[d]) begin
        if (wire_idle[d] >= 8) begin
          wire_rises[d] = 0;
          frame_bad[d]  = ($urandom_range(999) < corrupt_per_mille);
          frame_bit[d]  = $urandom_range(SB_FRAME_W - 1);
        end
        wire_rises[d]++;
        wire_idle[d] = 0;
      end else if (!c) begin
        wire_idle[d]++;
      end
      wire_prev[d] = c;
      if (frame_bad[d] && c && (wire_rises[d] == frame_bit[d] + 1)) x = !x;
      sb_rx_clk[1-d]  <= c;
      sb_rx_data[1-d] <= x;
    end
  end

  // --------------------------------------------------------------------------
  // Stand-ins for eye training, alignment and the lane map
  // --------------------------------------------------------------------------
  phy_mask_t dead_lanes[SIDES];
  bit        wrong_half[SIDES];
  bit        sweep_hang[SIDES];
  int        sweeps    [SIDES];

  // The sweep needs the partner's PRBS for its whole length
  task automatic dll_model(input int s);
    forever begin
      @(posedge clk);
      if (rst_n[s] && dll_sweep_start[s]) begin
        sweeps[s]++;
        for (int c = 0; c < SWEEP_CYCLES || sweep_hang[s]; c++) begin
          @(posedge clk);
          if (!rst_n[s] || dll_sweep_start[s] || state[s] != LT_DLL_TRAIN) break;
          // A partner that has given up and restarted no longer owes PRBS
          `CHECK(
              tx_pattern[1-s] == PAT_PRBS || state[1-s] == LT_RESET || state[1-s] == LT_SB_HELLO,
              $sformatf(
              "side %0d: sweep runs while the partner sends pattern %s", s, tx_pattern[1-s].name()
              ));
        end
        if (rst_n[s] && state[s] == LT_DLL_TRAIN) begin
          dll_lane_pass[s]  <= dll_lane_enable[s] & ~dead_lanes[1-s];
          dll_sweep_done[s] <= 1'b1;
          @(posedge clk);
          dll_sweep_done[s] <= 1'b0;
        end
      end
    end
  endtask

  // Alignment locks once the partner has sent training blocks for a while,
  // and the partner must keep sending them until it hears the result.
  task automatic align_model(input int s);
    forever begin
      @(posedge clk);
      if (rst_n[s] && align_search[s]) begin
        int run;
        align_done[s] <= 1'b0;
        run = 0;
        while (run < ALIGN_CYCLES) begin
          @(posedge clk);
          if (!rst_n[s] || state[s] != LT_ALIGN) break;
          if (tx_pattern[1-s] == PAT_TBLOCK) run++;
          else begin
            `CHECK(run == 0, $sformatf("side %0d: partner left training blocks during alignment", s
                   ));
            run = 0;
          end
        end
        if (rst_n[s] && state[s] == LT_ALIGN) begin
          align_lane_ok[s] <= align_lane_enable[s];
          align_done[s]    <= 1'b1;
        end
      end
    end
  endtask

  function automatic int ones(input phy_mask_t m);
    return $countones(m);
  endfunction

  function automatic phy_mask_t failures_mask(input int lanes[$]);
    phy_mask_t mask;
    mask = '0;
    foreach (lanes[k]) mask[lanes[k]] = 1'b1;
    return mask;
  endfunction

  // Map outcome from a good set and an FEC request: full or half width,
  // with or without FEC, or none. Half width uses lanes 0 to 8 if 8 of them
  // are good, else lanes 9 to 17, and FEC there needs lane 8 or 17 good and
  // outside the data lanes.
  function automatic void map_outcome(input phy_mask_t good, input bit fec_request, output bit ok,
                                      output bit half, output bit fec);
    bit low;
    bit up;
    bit parity_free;
    low = ones(good[8:0]) >= NUM_HALF_LANES;
    up = !low && ones(good[17:9]) >= NUM_HALF_LANES;
    parity_free = low ? ((good[8] && good[7:0] == '1) || good[17])
                      : (good[8] || (good[17] && good[16:9] == '1));
    ok = 1'b1;
    half = 1'b0;
    fec = fec_request;
    if (fec_request && ones(good) > NUM_DATA_LANES) return;
    half = 1'b1;
    if (fec_request && (low || up) && parity_free) return;
    half = 1'b0;
    fec  = 1'b0;
    if (ones(good) >= NUM_DATA_LANES) return;
    half = 1'b1;
    if (low || up) return;
    half = 1'b0;
    ok   = 1'b0;
  endfunction

  bit map_tx_fec[SIDES];
  bit map_rx_fec[SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n[s]) begin
        map_tx_ok[s]   <= 1'b0;
        map_rx_ok[s]   <= 1'b0;
        map_tx_half[s] <= 1'b0;
        map_rx_half[s] <= 1'b0;
        map_tx_fec[s]  <= 1'b0;
        map_rx_fec[s]  <= 1'b0;
      end else if (map_load[s]) begin
        bit ok;
        bit half;
        bit fec;
        map_outcome(map_tx_good[s], map_tx_fec_req[s], ok, half, fec);
        map_tx_ok[s]   <= ok;
        map_tx_half[s] <= half ^ wrong_half[s];
        map_tx_fec[s]  <= fec;
        map_outcome(map_rx_good[s], map_rx_fec_req[s], ok, half, fec);
        map_rx_ok[s]   <= ok;
        map_rx_half[s] <= half;
        map_rx_fec[s]  <= fec;
      end
    end
  end

  // The receiver frames once the partner has sent flits for a while
  int flit_run[SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (tx_pattern[1-s] == PAT_FLIT) flit_run[s]++;
      else flit_run[s] = 0;
      rx_framed[s] <= (state[s] == LT_ACTIVE) && (flit_run[s] > FRAME_CYCLES);
    end
  end

  // --------------------------------------------------------------------------
  // Checks every cycle and event counts
  // --------------------------------------------------------------------------
  int n_link_up   [SIDES];
  int n_link_down [SIDES];
  int n_clear     [SIDES];
  int n_retrain   [SIDES];
  int n_train_fail[SIDES];
  int n_lane_fail [SIDES];
  int n_replay    [SIDES];
  int n_pool_load [SIDES];
  bit up_prev     [SIDES];

  function automatic tx_pattern_e pattern_of(input ltsm_state_e st);
    case (st)
      LT_DLL_TRAIN:                  return PAT_PRBS;
      LT_ALIGN, LT_REPAIR, LT_PARAM: return PAT_TBLOCK;
      LT_ACTIVE, LT_RETRAIN:         return PAT_FLIT;
      default:                       return PAT_OFF;
    endcase
  endfunction

  bit          debug;
  ltsm_state_e state_prev   [SIDES];

  // Link clear timing against the release busy input
  bit          clear_waiting[SIDES];
  bit          busy_prev    [SIDES];
  bit          sel_prev     [SIDES];
  int          clear_delay  [SIDES];
  int          fall_cycle   [SIDES];

  always @(posedge clk) begin
    cycle++;
    for (int s = 0; s < SIDES; s++) begin
      if (debug && state[s] != state_prev[s]) begin
        $display("%0d: side %0d %s -> %s", cycle, s, state_prev[s].name(), state[s].name());
      end
      state_prev[s] = state[s];
    end
    for (int s = 0; s < SIDES; s++) begin
      if (rst_n[s]) begin
        `CHECK(tx_pattern[s] == pattern_of(state[s]), $sformatf(
               "side %0d: pattern %s in state %s", s, tx_pattern[s].name(), state[s].name()));
        `CHECK(link_active[s] == (state[s] == LT_ACTIVE), $sformatf(
               "side %0d: link active %0b in state %s", s, link_active[s], state[s].name()));
        `CHECK(dll_track_en[s] == link_active[s], $sformatf(
               "side %0d: tracking %0b", s, dll_track_en[s]));
        `CHECK(!link_active[s] || link_up[s], $sformatf("side %0d: active without link", s));
        begin
          bit fall;
          bit pending;
          fall    = up_prev[s] && !link_up[s];
          pending = fall || clear_waiting[s];
          if (fall) fall_cycle[s] = cycle;
          `CHECK(link_clear[s] == (pending && !busy_prev[s]), $sformatf(
                 "side %0d: link clear %0b, pending %0b, release busy %0b, link up %0b to %0b",
                 s,
                 link_clear[s],
                 pending,
                 busy_prev[s],
                 up_prev[s],
                 link_up[s]
                 ));
          if (link_clear[s]) clear_delay[s] = cycle - fall_cycle[s];
          clear_waiting[s] = pending && busy_prev[s];
          busy_prev[s]     = rx_release_busy[s];
        end

        // Mode: off without link state, changed only at an entry to active
        // or a link-down, and set only when both sides enable it
        `CHECK(link_up[s] || !sel_mode[s], $sformatf("side %0d: selective mode without link", s));
        if (evt_link_up[s]) begin
          `CHECK(sel_mode[s] == (sel_enable[0] && sel_enable[1]), $sformatf(
                 "side %0d: selective mode %0b with enables %0b and %0b",
                 s,
                 sel_mode[s],
                 sel_enable[0],
                 sel_enable[1]
                 ));
        end else if (sel_mode[s] != sel_prev[s]) begin
          `CHECK(!sel_mode[s] && up_prev[s] && !link_up[s], $sformatf(
                 "side %0d: selective mode changed to %0b outside link-up", s, sel_mode[s]));
        end
        sel_prev[s] = sel_mode[s];
        if (pool_load[s]) begin
          `CHECK(partner_pool[s] == default_pools(), $sformatf(
                 "side %0d: partner pools %p", s, partner_pool[s]));
        end
        if (evt_link_up[s]) n_link_up[s]++;
        if (evt_link_down[s]) n_link_down[s]++;
        if (link_clear[s]) n_clear[s]++;
        if (evt_retrain[s]) n_retrain[s]++;
        if (evt_train_fail[s]) n_train_fail[s]++;
        if (evt_lane_fail[s]) n_lane_fail[s]++;
        if (rp_replay_all[s]) n_replay[s]++;
        if (pool_load[s]) n_pool_load[s]++;
        up_prev[s] = link_up[s];
      end else begin
        up_prev[s]       = 1'b0;
        clear_waiting[s] = 1'b0;
        busy_prev[s]     = rx_release_busy[s];
        sel_prev[s]      = 1'b0;
      end
    end
  end


  // --------------------------------------------------------------------------
  // Idle parameters in PARAM responses and at the partner
  // --------------------------------------------------------------------------
  localparam logic [3:0] CODE_PARAM = 4'd6;

  typedef struct packed {
    logic [3:0] blocks;
    logic       support;
  } pm_param_t;

  // Parameters that a response built now would carry
  function automatic pm_param_t pm_advertised(input int s);
    pm_param_t v;
    v.support = pm_enable[s];
    v.blocks  = (pm_exit_blocks[s] < PM_EXIT_MIN) ? 4'(PM_EXIT_MIN) : pm_exit_blocks[s];
    return v;
  endfunction

  bit              ind_seen    [SIDES];
  logic      [3:0] ind_code    [SIDES];
  pm_param_t       ind_param   [SIDES];
  pm_param_t       built_param [SIDES];
  pm_param_t       partner_exp [SIDES];
  bit              pm_up_prev  [SIDES];
  bit              param_sent  [SIDES];
  int              n_param_rsp [SIDES];
  int              n_param_late[SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n[s]) begin
        ind_seen[s]    = 1'b0;
        partner_exp[s] = '0;
        pm_up_prev[s]  = 1'b0;
        param_sent[s]  = 1'b0;
        continue;
      end

      // Response to the indication of the previous cycle
      if (ind_seen[s]) begin
        sb_payload_t rsp;
        rsp = tind_rsp_payload[s];
        `CHECK(tind_rsp_valid[s] && rsp[3:0] == ind_code[s], $sformatf(
               "side %0d: no response with code %0d after its indication", s, ind_code[s]));
        if (ind_code[s] == CODE_PARAM) begin
          `CHECK(rsp[12:8] == ind_param[s] && rsp[SB_PAYLOAD_W-1:13] == '0, $sformatf(
                 "side %0d: PARAM response %h, expected support %0b and %0d blocks",
                 s,
                 rsp,
                 ind_param[s].support,
                 ind_param[s].blocks
                 ));
          built_param[s] = ind_param[s];
        end else begin
          `CHECK(rsp[SB_PAYLOAD_W-1:8] == '0, $sformatf(
                 "side %0d: response %h to code %0d has bits above the state", s, rsp, ind_code[s]
                 ));
        end
      end
      ind_seen[s] = tind_valid[s];
      if (tind_valid[s]) begin
        ind_code[s]  = tind_hello[s] ? SB_TCODE_HELLO : tind_payload[s][3:0];
        ind_param[s] = pm_advertised(s);
      end

      // Partner parameters: set by the answer to the PARAM request of the
      // exchange in progress, and cleared in the cycle in which the link goes
      // down. An answer that arrives after the side has left the exchange
      // belongs to an abandoned request and is not taken.
      if (state[s] != LT_PARAM) param_sent[s] = 1'b0;
      if (pm_up_prev[s] && !link_up[s]) partner_exp[s] = '0;
      `CHECK(
          partner_support[s] == partner_exp[s].support
             && partner_blocks[s] == partner_exp[s].blocks,
          $sformatf(
          "side %0d: partner support %0b and %0d blocks, expected %0b and %0d",
          s,
          partner_support[s],
          partner_blocks[s],
          partner_exp[s].support,
          partner_exp[s].blocks
          ));
      if (trsp_valid[s] && trsp_payload[s][3:0] == CODE_PARAM && !param_sent[s]) begin
        n_param_late[s]++;
        if (debug) $display("%0d: side %0d late PARAM answer in %s", cycle, s, state[s].name());
      end else if (trsp_valid[s] && trsp_payload[s][3:0] == CODE_PARAM) begin
        `CHECK(trsp_payload[s][12:8] == built_param[1-s], $sformatf(
               "side %0d: PARAM answer carries %h, the partner built %h",
               s,
               trsp_payload[s][12:8],
               built_param[1-s]
               ));
        partner_exp[s] = built_param[1-s];
        n_param_rsp[s]++;
      end
      if (treq_valid[s] && treq_ready[s] && treq_payload[s][3:0] == CODE_PARAM) begin
        param_sent[s] = 1'b1;
      end
      pm_up_prev[s] = link_up[s];
    end
  end

  // --------------------------------------------------------------------------
  // FEC request in the REPAIR report and at the map load
  // --------------------------------------------------------------------------
  // The report carries the request as sampled when the report is built, on
  // the edge that enters lane repair, and the map load gives the own and the
  // partner's reported requests.
  localparam logic [3:0] CODE_REPAIR = 4'd5;
  localparam int REPAIR_FEC_BIT = 4 + NUM_PHY_LANES;

  ltsm_state_e fec_state_prev[SIDES];
  bit          fec_prev      [SIDES];
  bit          fec_built     [SIDES];
  bit          fec_sent      [SIDES];
  int          n_repair_sent [SIDES];
  int          n_fec_loads   [SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n[s]) begin
        fec_state_prev[s] = LT_RESET;
        fec_prev[s]       = fec_request[s];
        continue;
      end
      if (state[s] == LT_REPAIR && fec_state_prev[s] != LT_REPAIR) fec_built[s] = fec_prev[s];
      if (treq_valid[s] && treq_ready[s] && treq_payload[s][3:0] == CODE_REPAIR) begin
        `CHECK(
            treq_payload[s][REPAIR_FEC_BIT] == fec_built[s]
                 && treq_payload[s][SB_PAYLOAD_W-1:REPAIR_FEC_BIT+1] == '0,
            $sformatf(
            "side %0d: REPAIR report %h, expected FEC request %0b", s, treq_payload[s], fec_built[s]
            ));
        fec_sent[s] = treq_payload[s][REPAIR_FEC_BIT];
        n_repair_sent[s]++;
      end
      if (map_load[s]) begin
        `CHECK(map_rx_fec_req[s] == fec_sent[s] && map_tx_fec_req[s] == fec_sent[1-s], $sformatf(
               "side %0d: map load with requests rx %0b tx %0b, reported %0b and %0b by the partner",
               s,
               map_rx_fec_req[s],
               map_tx_fec_req[s],
               fec_sent[s],
               fec_sent[1-s]
               ));
        n_fec_loads[s]++;
      end
      fec_state_prev[s] = state[s];
      fec_prev[s]       = fec_request[s];
    end
  end

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------
  int base_link_up   [SIDES];
  int base_link_down [SIDES];
  int base_clear     [SIDES];
  int base_retrain   [SIDES];
  int base_train_fail[SIDES];
  int base_lane_fail [SIDES];
  int base_replay    [SIDES];
  int base_pool_load [SIDES];

  function automatic void snapshot();
    for (int s = 0; s < SIDES; s++) begin
      base_link_up[s]    = n_link_up[s];
      base_link_down[s]  = n_link_down[s];
      base_clear[s]      = n_clear[s];
      base_retrain[s]    = n_retrain[s];
      base_train_fail[s] = n_train_fail[s];
      base_lane_fail[s]  = n_lane_fail[s];
      base_replay[s]     = n_replay[s];
      base_pool_load[s]  = n_pool_load[s];
    end
  endfunction

  // Waits until both sides are active and returns the cycles taken
  task automatic wait_active(input int limit, input string phase, output int taken);
    int start;
    start = cycle;
    while (!(link_active[0] && link_active[1]) && (cycle - start < limit)) @(posedge clk);
    taken = cycle - start;
    `CHECK(link_active[0] && link_active[1], $sformatf(
           "%s: not active after %0d cycles", phase, taken));
    $display("RESULT %s active after %0d cycles", phase, taken);
    // Let the event counters see the last cycle
    repeat (2) @(posedge clk);
  endtask

  // A retrain must freeze the link within a few cycles of its cause
  task automatic wait_left(input string phase);
    int start;
    start = cycle;
    while (link_active[0] && link_active[1] && (cycle - start < 8)) @(posedge clk);
    `CHECK(!(link_active[0] && link_active[1]), $sformatf("%s: link did not leave active", phase));
  endtask

  task automatic hold_active(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      `CHECK(link_active[0] && link_active[1], "link left active without cause");
    end
  endtask

  task automatic reset_side(input int s);
    rst_n[s] <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n[s] <= 1'b1;
  endtask

  function automatic void expect_counts(input string phase, input int s, input int link_up_n,
                                        input int clear_n, input int retrain_n, input int replay_n,
                                        input int pool_n);
    `CHECK(n_link_up[s] - base_link_up[s] == link_up_n, $sformatf(
           "%s: side %0d link-up events %0d, expected %0d",
           phase,
           s,
           n_link_up[s] - base_link_up[s],
           link_up_n
           ));
    `CHECK(
        n_clear[s] - base_clear[s] == clear_n, $sformatf(
        "%s: side %0d link clears %0d, expected %0d", phase, s, n_clear[s] - base_clear[s], clear_n
        ));
    `CHECK(n_link_down[s] - base_link_down[s] == clear_n, $sformatf(
           "%s: side %0d link-down events %0d, expected %0d",
           phase,
           s,
           n_link_down[s] - base_link_down[s],
           clear_n
           ));
    `CHECK(n_retrain[s] - base_retrain[s] == retrain_n, $sformatf(
           "%s: side %0d retrains %0d, expected %0d",
           phase,
           s,
           n_retrain[s] - base_retrain[s],
           retrain_n
           ));
    `CHECK(
        n_replay[s] - base_replay[s] == replay_n, $sformatf(
        "%s: side %0d replays %0d, expected %0d", phase, s, n_replay[s] - base_replay[s], replay_n
        ));
    `CHECK(n_pool_load[s] - base_pool_load[s] == pool_n, $sformatf(
           "%s: side %0d pool loads %0d, expected %0d",
           phase,
           s,
           n_pool_load[s] - base_pool_load[s],
           pool_n
           ));
  endfunction

  int per_mille;
  string scenario;
  int train_limit;
  int taken;
  int offset;

  // --------------------------------------------------------------------------
  // Retrains, repair, link-downs and resets
  // --------------------------------------------------------------------------
  task automatic run_main();

    // Software retrain on A, then a CRC burst on B
    snapshot();
    `PULSE(sw_retrain[0])
    wait_left("retrain");
    `CHECK(!link_active[0] && link_up[0], "software retrain: link not frozen");
    wait_active(train_limit, "retrain", taken);
    for (int s = 0; s < SIDES; s++) expect_counts("retrain", s, 1, 0, 1, 1, 0);
    `CHECK(retrain_cause[0] == RC_SOFTWARE && retrain_cause[1] == RC_PARTNER, $sformatf(
           "software retrain: causes %s and %s", retrain_cause[0].name(), retrain_cause[1].name()));
    hold_active(2000);
    snapshot();
    `PULSE(rx_crc_burst[1])
    wait_left("crc burst");
    wait_active(train_limit, "crc burst", taken);
    for (int s = 0; s < SIDES; s++) expect_counts("crc burst", s, 1, 0, 1, 1, 0);
    `CHECK(retrain_cause[0] == RC_PARTNER && retrain_cause[1] == RC_CRC_BURST, $sformatf(
           "crc burst: causes %s and %s", retrain_cause[0].name(), retrain_cause[1].name()));
    for (int s = 0; s < SIDES; s++) begin
      `CHECK(n_lane_fail[s] == base_lane_fail[s], $sformatf(
             "side %0d: lane failure in a retrain with every lane good", s));
    end
    hold_active(2000);

    // A lane dies: the retrain repairs it and the link stays up
    snapshot();
    dead_lanes[1] = 18'h0_0010;
    `PULSE(dll_retrain_req[0])
    wait_left("lane repair");
    wait_active(train_limit, "lane repair", taken);
    for (int s = 0; s < SIDES; s++) expect_counts("lane repair", s, 1, 0, 1, 1, 0);
    `CHECK(map_rx_good[0] == ~18'h0_0010 && map_tx_good[1] == ~18'h0_0010,
           "lane repair: dead lane still in the good sets");
    `CHECK(retrain_cause[0] == RC_EYE_EDGE && retrain_cause[1] == RC_PARTNER, $sformatf(
           "lane repair: causes %s and %s", retrain_cause[0].name(), retrain_cause[1].name()));
    for (int s = 0; s < SIDES; s++) begin
      `CHECK(
          n_lane_fail[s] - base_lane_fail[s] == 1, $sformatf(
          "side %0d: %0d lane failure events at the repair", s, n_lane_fail[s] - base_lane_fail[s]
          ));
    end
    hold_active(2000);

    // Partner reset: A hears a fresh hello and takes the link down
    snapshot();
    reset_side(1);
    wait_active(train_limit + 4000, "partner reset", taken);
    expect_counts("partner reset", 0, 1, 1, 0, 0, 1);
    expect_counts("partner reset", 1, 1, 0, 0, 0, 1);
    hold_active(2000);

    // A retrain that can never finish ends in link-down on both sides
    snapshot();
    sweep_hang[0] = 1'b1;
    `PULSE(sw_retrain[0])
    while (!(n_clear[0] > base_clear[0] && n_clear[1] > base_clear[1])
           && (cycle < WATCHDOG - 100_000)) begin
      @(posedge clk);
    end
    `CHECK(
        n_train_fail[0] - base_train_fail[0] + n_train_fail[1] - base_train_fail[1]
           >= int'(retrain_limit),
        "failing retrain: too few training failures");
    $display("RESULT failing retrain: failures A=%0d B=%0d, link down at cycle %0d",
             n_train_fail[0] - base_train_fail[0], n_train_fail[1] - base_train_fail[1], cycle);
    sweep_hang[0] = 1'b0;
    wait_active(2 * train_limit, "after link-down", taken);
    for (int s = 0; s < SIDES; s++) begin
      `CHECK(n_clear[s] - base_clear[s] == 1, $sformatf(
             "failing retrain: side %0d cleared %0d times", s, n_clear[s] - base_clear[s]));
      `CHECK(
          n_pool_load[s] - base_pool_load[s] == 1, $sformatf(
          "failing retrain: side %0d pools loaded %0d times", s, n_pool_load[s] - base_pool_load[s]
          ));
    end
    hold_active(2000);

    // Too many dead lanes leave no map, and a map that disagrees on the
    // width fails the parameter check. Each ends in link-down and the link
    // returns once the fault is gone.
    for (int fault = 0; fault < 2; fault++) begin
      string phase;
      phase = (fault == 0) ? "no map" : "width mismatch";
      snapshot();
      if (fault == 0) dead_lanes[1] = 18'h3_F81F;
      else wrong_half[1] = 1'b1;
      `PULSE(sw_retrain[0])
      // The partner follows once the retrain request reaches it
      while (link_active[0] || link_active[1]) @(posedge clk);
      while (!(n_clear[0] > base_clear[0] && n_clear[1] > base_clear[1])
             && (cycle < WATCHDOG - 100_000)) begin
        @(posedge clk);
        `CHECK(!link_active[0] && !link_active[1], $sformatf("%s: link active with a fault", phase
               ));
      end
      // A side restarted by the partner's new hello does not count a failure,
      // so only the side that gives first is sure to reach the limit.
      `CHECK(
          n_train_fail[0] - base_train_fail[0] >= int'(retrain_limit)
             || n_train_fail[1] - base_train_fail[1] >= int'(retrain_limit),
          $sformatf(
          "%s: failures A=%0d B=%0d",
          phase,
          n_train_fail[0] - base_train_fail[0],
          n_train_fail[1] - base_train_fail[1]
          ));
      dead_lanes[1] = '0;
      wrong_half[1] = 1'b0;
      wait_active(2 * train_limit, phase, taken);
      for (int s = 0; s < SIDES; s++) expect_counts(phase, s, 1, 1, 1, 0, 1);
      hold_active(2000);
    end

    // Reset of A in the middle of a retrain: B still holds link state and
    // takes the link down on A's fresh hello.
    snapshot();
    `PULSE(sw_retrain[1])
    wait_left("reset in retrain");
    repeat ($urandom_range(20_000, 2_000)) @(posedge clk);
    reset_side(0);
    wait_active(train_limit + 4000, "reset in retrain", taken);
    expect_counts("reset in retrain", 0, 1, 0, 1, 0, 1);
    expect_counts("reset in retrain", 1, 1, 1, 1, 0, 1);
    hold_active(2000);

    // Training waits for its enable, and a reset of A in the middle of the
    // first training only delays it.
    snapshot();
    train_enable <= 1'b0;
    rst_n[0]     <= 1'b0;
    rst_n[1]     <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n[0] <= 1'b1;
    rst_n[1] <= 1'b1;
    repeat (5000) begin
      @(posedge clk);
      `CHECK(state[0] == LT_RESET && state[1] == LT_RESET, "training started without enable");
    end
    train_enable <= 1'b1;
    repeat ($urandom_range(20_000, 1_000)) @(posedge clk);
    reset_side(0);
    wait_active(train_limit + 4000, "reset in training", taken);
    for (int s = 0; s < SIDES; s++) expect_counts("reset in training", s, 1, 0, 0, 0, 1);
    hold_active(2000);

  endtask

  // --------------------------------------------------------------------------
  // Replay mode negotiation
  // --------------------------------------------------------------------------
  task automatic check_sel(input string phase, input bit expected);
    for (int s = 0; s < SIDES; s++) begin
      `CHECK(sel_mode[s] == expected, $sformatf(
             "%s: side %0d selective mode %0b, expected %0b", phase, s, sel_mode[s], expected));
    end
  endtask

  task automatic run_sel_mode();
    check_sel("both enabled", 1'b1);

    // B withdraws its enable: the mode holds until the next parameter exchange
    sel_enable[1] = 1'b0;
    hold_active(2000);
    check_sel("enable withdrawn while active", 1'b1);
    snapshot();
    `PULSE(sw_retrain[0])
    wait_left("retrain with B disabled");
    wait_active(train_limit, "retrain with B disabled", taken);
    for (int s = 0; s < SIDES; s++) expect_counts("retrain with B disabled", s, 1, 0, 1, 1, 0);
    check_sel("retrain with B disabled", 1'b0);
    hold_active(1000);

    // Both enabled again: the next retrain confirms selective mode
    sel_enable[1] = 1'b1;
    hold_active(1000);
    check_sel("enable restored while active", 1'b0);
    `PULSE(sw_retrain[1])
    wait_left("retrain with both enabled");
    wait_active(train_limit, "retrain with both enabled", taken);
    check_sel("retrain with both enabled", 1'b1);
    hold_active(1000);

    // A link-down clears the mode, and a link-up with A disabled is go-back-N
    sel_enable[0] = 1'b0;
    snapshot();
    reset_side(1);
    while (link_up[0]) @(posedge clk);
    `CHECK(!sel_mode[0], "selective mode kept over a link-down");
    wait_active(train_limit + 4000, "link-up with A disabled", taken);
    expect_counts("link-up with A disabled", 0, 1, 1, 0, 0, 1);
    check_sel("link-up with A disabled", 1'b0);
    hold_active(1000);

    // Training from reset with both enabled
    sel_enable[0] = 1'b1;
    reset_side(0);
    wait_active(train_limit + 4000, "link-up with both enabled", taken);
    check_sel("link-up with both enabled", 1'b1);
    hold_active(1000);
  endtask

  // --------------------------------------------------------------------------
  // Retrain causes of the DLL control
  // --------------------------------------------------------------------------
  task automatic expect_causes(input string phase, input retrain_cause_e cause_a,
                               input retrain_cause_e cause_b);
    `CHECK(retrain_cause[0] == cause_a && retrain_cause[1] == cause_b, $sformatf(
           "%s: causes %s and %s, expected %s and %s",
           phase,
           retrain_cause[0].name(),
           retrain_cause[1].name(),
           cause_a.name(),
           cause_b.name()));
  endtask

  task automatic retrain_done(input string phase);
    wait_left(phase);
    wait_active(train_limit, phase, taken);
    for (int s = 0; s < SIDES; s++) expect_counts(phase, s, 1, 0, 1, 1, 0);
    hold_active(1000);
  endtask

  task automatic run_move_fail();
    // The move flag alone starts nothing
    dll_retrain_move[0] <= 1'b1;
    hold_active(200);
    dll_retrain_move[0] <= 1'b0;

    // A move that could not be made
    snapshot();
    dll_retrain_move[0] <= 1'b1;
    `PULSE(dll_retrain_req[0])
    dll_retrain_move[0] <= 1'b0;
    retrain_done("move failure");
    expect_causes("move failure", RC_MOVE_FAIL, RC_PARTNER);

    // The same request without the flag is an eye edge
    snapshot();
    `PULSE(dll_retrain_req[1])
    retrain_done("eye edge");
    expect_causes("eye edge", RC_PARTNER, RC_EYE_EDGE);

    // Precedence over a replay timeout burst in the same cycle
    snapshot();
    dll_retrain_move[1] <= 1'b1;
    dll_retrain_req[1]  <= 1'b1;
    rp_timeout_burst[1] <= 1'b1;
    @(posedge clk);
    dll_retrain_move[1] <= 1'b0;
    dll_retrain_req[1]  <= 1'b0;
    rp_timeout_burst[1] <= 1'b0;
    retrain_done("move failure with replay timeouts");
    expect_causes("move failure with replay timeouts", RC_PARTNER, RC_MOVE_FAIL);

    // Lost lock in the same cycle ranks above it
    snapshot();
    dll_retrain_move[0] <= 1'b1;
    dll_retrain_req[0]  <= 1'b1;
    rx_lost_lock[0]     <= 1'b1;
    @(posedge clk);
    dll_retrain_move[0] <= 1'b0;
    dll_retrain_req[0]  <= 1'b0;
    rx_lost_lock[0]     <= 1'b0;
    retrain_done("move failure with lost lock");
    expect_causes("move failure with lost lock", RC_LOST_LOCK, RC_PARTNER);
  endtask

  // --------------------------------------------------------------------------
  // Link clear held back while the receive side drains
  // --------------------------------------------------------------------------
  task automatic run_release_hold();
    int busy_cycles;

    // A still drains accepted flits when B resets
    busy_cycles = 100;
    snapshot();
    rx_release_busy[0] <= 1'b1;
    reset_side(1);
    while (link_up[0]) @(posedge clk);
    repeat (busy_cycles) begin
      @(posedge clk);
      `CHECK(!link_up[0] && state[0] == LT_RESET,
             "link-down did not proceed while the clear waits");
    end
    `CHECK(n_clear[0] == base_clear[0], "link clear not held back while release busy");
    `CHECK(n_link_down[0] == base_link_down[0] + 1, "link-down event not at the link-down");
    rx_release_busy[0] <= 1'b0;
    repeat (4) @(posedge clk);
    `CHECK(n_clear[0] == base_clear[0] + 1, "no link clear after release busy fell");
    `CHECK(clear_delay[0] > busy_cycles && clear_delay[0] <= 128, $sformatf(
           "link clear %0d cycles after the link-down, busy for %0d", clear_delay[0], busy_cycles));
    $display("RESULT link clear %0d cycles after the link-down", clear_delay[0]);
    wait_active(train_limit + 4000, "after held clear", taken);
    expect_counts("after held clear", 0, 1, 1, 0, 0, 1);
    expect_counts("after held clear", 1, 1, 0, 0, 0, 1);
    hold_active(1000);

    // Busy low for one cycle only: the clear follows that cycle
    snapshot();
    rx_release_busy[0] <= 1'b1;
    reset_side(1);
    while (link_up[0]) @(posedge clk);
    repeat (20) @(posedge clk);
    rx_release_busy[0] <= 1'b0;
    @(posedge clk);
    rx_release_busy[0] <= 1'b1;
    repeat (30) @(posedge clk);
    rx_release_busy[0] <= 1'b0;
    `CHECK(n_clear[0] == base_clear[0] + 1, $sformatf(
           "%0d link clears for one link-down", n_clear[0] - base_clear[0]));
    wait_active(train_limit + 4000, "after short release", taken);
    expect_counts("after short release", 0, 1, 1, 0, 0, 1);

    // Busy already low: the clear comes with the link-down as before
    snapshot();
    reset_side(1);
    wait_active(train_limit + 4000, "release idle", taken);
    expect_counts("release idle", 0, 1, 1, 0, 0, 1);
    `CHECK(clear_delay[0] == 0, $sformatf("link clear %0d cycles after link-down", clear_delay[0]));
    hold_active(1000);
  endtask


  // --------------------------------------------------------------------------
  // Low-power idle: advertised parameters and the failed exit retrain
  // --------------------------------------------------------------------------
  bit pm_stir_on;

  // Changes the idle settings of both sides at random times, so that every
  // exchange samples whatever is set when its response is built
  task automatic pm_stir();
    forever begin
      repeat ($urandom_range(5000, 100)) @(posedge clk);
      if (pm_stir_on) begin
        int s;
        s = $urandom_range(SIDES - 1);
        pm_enable[s]      <= $urandom;
        pm_exit_blocks[s] <= 4'($urandom);
      end
    end
  endtask

  task automatic expect_partner_pm(input string phase, input int s, input bit support,
                                   input int blocks);
    `CHECK(partner_support[s] == support && int'(partner_blocks[s]) == blocks, $sformatf(
           "%s: side %0d partner support %0b and %0d blocks, expected %0b and %0d",
           phase,
           s,
           partner_support[s],
           partner_blocks[s],
           support,
           blocks));
  endtask

  task automatic run_pm();
    int rsp_base[SIDES];
    int side;

    // Every retrain exchanges parameters again while the settings move
    repeat (3) begin
      side = $urandom_range(SIDES - 1);
      snapshot();
      `PULSE(sw_retrain[side])
      retrain_done("retrain with moving settings");
    end
    pm_stir_on = 1'b0;

    // Fixed settings, the exit length of B below the least
    pm_enable[0]      <= 1'b1;
    pm_exit_blocks[0] <= 4'd15;
    pm_enable[1]      <= 1'b0;
    pm_exit_blocks[1] <= 4'd1;
    @(posedge clk);

    // A failed exit retrains with its own cause, and both sides exchange
    // parameters again
    snapshot();
    foreach (rsp_base[s]) rsp_base[s] = n_param_rsp[s];
    `PULSE(pm_retrain[0])
    retrain_done("failed exit");
    expect_causes("failed exit", RC_IDLE_EXIT, RC_PARTNER);
    for (int s = 0; s < SIDES; s++) begin
      `CHECK(n_param_rsp[s] - rsp_base[s] == 1, $sformatf(
             "failed exit: side %0d took %0d PARAM answers", s, n_param_rsp[s] - rsp_base[s]));
    end
    expect_partner_pm("failed exit", 0, 1'b0, PM_EXIT_MIN);
    expect_partner_pm("failed exit", 1, 1'b1, 15);

    // Settings changed in the active state wait for the next exchange
    pm_enable[1]      <= 1'b1;
    pm_exit_blocks[1] <= 4'd0;
    pm_enable[0]      <= 1'b0;
    pm_exit_blocks[0] <= 4'd7;
    hold_active(1000);
    expect_partner_pm("settings changed while active", 0, 1'b0, PM_EXIT_MIN);
    expect_partner_pm("settings changed while active", 1, 1'b1, 15);
    snapshot();
    `PULSE(pm_retrain[1])
    retrain_done("failed exit on B");
    expect_causes("failed exit on B", RC_PARTNER, RC_IDLE_EXIT);
    expect_partner_pm("failed exit on B", 0, 1'b1, PM_EXIT_MIN);
    expect_partner_pm("failed exit on B", 1, 1'b0, 7);

    // Ranking against other triggers in the same cycle
    snapshot();
    pm_retrain[0]   <= 1'b1;
    rx_crc_burst[0] <= 1'b1;
    pm_retrain[1]   <= 1'b1;
    sw_retrain[1]   <= 1'b1;
    @(posedge clk);
    pm_retrain[0]   <= 1'b0;
    rx_crc_burst[0] <= 1'b0;
    pm_retrain[1]   <= 1'b0;
    sw_retrain[1]   <= 1'b0;
    retrain_done("failed exit with other triggers");
    expect_causes("failed exit with other triggers", RC_CRC_BURST, RC_IDLE_EXIT);

    // Outside the active state the request starts nothing
    snapshot();
    `PULSE(sw_retrain[0])
    wait_left("failed exit in retrain");
    repeat (50) begin
      @(posedge clk);
      side = $urandom_range(SIDES - 1);
      if (!link_active[0] && !link_active[1]) `PULSE(pm_retrain[side])
    end
    wait_active(train_limit, "failed exit in retrain", taken);
    for (int s = 0; s < SIDES; s++) expect_counts("failed exit in retrain", s, 1, 0, 1, 1, 0);
    expect_causes("failed exit in retrain", RC_SOFTWARE, RC_PARTNER);
    hold_active(1000);

    // A link-down clears the partner parameters until the next exchange
    snapshot();
    reset_side(1);
    while (link_up[0]) @(posedge clk);
    expect_partner_pm("link-down", 0, 1'b0, 0);
    expect_partner_pm("partner in reset", 1, 1'b0, 0);
    pm_enable[1]      <= 1'b1;
    pm_exit_blocks[1] <= 4'd9;
    wait_active(train_limit + 4000, "link-up after reset", taken);
    expect_counts("link-up after reset", 0, 1, 1, 0, 0, 1);
    expect_partner_pm("link-up after reset", 0, 1'b1, 9);
    expect_partner_pm("link-up after reset", 1, 1'b0, 7);
    hold_active(1000);

    // A link-down after failed retrains
    snapshot();
    sweep_hang[0] = 1'b1;
    `PULSE(pm_retrain[0])
    while (!(n_clear[0] > base_clear[0] && n_clear[1] > base_clear[1])
           && (cycle < WATCHDOG - 100_000)) begin
      @(posedge clk);
    end
    `CHECK(n_clear[0] > base_clear[0] && n_clear[1] > base_clear[1],
           "retrain limit: no link-down on both sides");
    sweep_hang[0] = 1'b0;
    wait_active(2 * train_limit, "link-up after the retrain limit", taken);
    expect_partner_pm("link-up after the retrain limit", 0, 1'b1, 9);
    expect_partner_pm("link-up after the retrain limit", 1, 1'b0, 7);
    hold_active(1000);
  endtask

  // --------------------------------------------------------------------------
  // FEC requests at retrains and at link-up
  // --------------------------------------------------------------------------
  // Lanes 3 and 12 fail toward A, so A's request chooses between full width
  // without FEC and half width with it. Lane 7 fails toward B, which keeps
  // full width with or without FEC.
  task automatic check_fec(input string phase, input bit request_a, input bit request_b);
    for (int s = 0; s < SIDES; s++) begin
      bit ok;
      bit half;
      bit fec;
      map_outcome(~dead_lanes[1-s], s == 0 ? request_a : request_b, ok, half, fec);
      `CHECK(map_rx_fec[s] == fec && map_rx_half[s] == half && map_rx_ok[s], $sformatf(
             "%s: side %0d receive map FEC %0b half %0b, expected FEC %0b half %0b",
             phase,
             s,
             map_rx_fec[s],
             map_rx_half[s],
             fec,
             half
             ));
      `CHECK(map_tx_fec[1-s] == fec && map_tx_half[1-s] == half && map_tx_ok[1-s], $sformatf(
             "%s: side %0d transmit map FEC %0b half %0b, expected FEC %0b half %0b",
             phase,
             1 - s,
             map_tx_fec[1-s],
             map_tx_half[1-s],
             fec,
             half
             ));
    end
  endtask

  task automatic run_fec();
    int order[4] = '{2, 1, 3, 0};
    int loads[SIDES];

    dead_lanes[1] = failures_mask('{3, 12});
    dead_lanes[0] = failures_mask('{7});

    // Each combination of requests, set while active and taken at a retrain
    foreach (order[k]) begin
      string phase;
      phase = $sformatf("requests A %0b B %0b", order[k][0], order[k][1]);
      fec_request[0] <= order[k][0];
      fec_request[1] <= order[k][1];
      hold_active(500);
      snapshot();
      foreach (loads[s]) loads[s] = n_fec_loads[s];
      `PULSE(sw_retrain[k%SIDES])
      retrain_done(phase);
      check_fec(phase, order[k][0], order[k][1]);
      for (int s = 0; s < SIDES; s++) begin
        `CHECK(n_fec_loads[s] - loads[s] == 1, $sformatf(
               "%s: side %0d loaded its maps %0d times", phase, s, n_fec_loads[s] - loads[s]));
      end
    end

    // A request changed after the report was built waits for the next one
    fec_request[0] <= 1'b1;
    hold_active(500);
    snapshot();
    `PULSE(sw_retrain[1])
    wait_left("request changed in repair");
    while (state[0] != LT_REPAIR) @(posedge clk);
    fec_request[0] <= 1'b0;
    wait_active(train_limit, "request changed in repair", taken);
    for (int s = 0; s < SIDES; s++) expect_counts("request changed in repair", s, 1, 0, 1, 1, 0);
    check_fec("request changed in repair", 1'b1, 1'b0);
    hold_active(500);

    // Training from reset with both requests set
    fec_request[0] <= 1'b1;
    fec_request[1] <= 1'b1;
    snapshot();
    reset_side(0);
    wait_active(train_limit + 4000, "link-up with FEC requested", taken);
    expect_counts("link-up with FEC requested", 0, 1, 0, 0, 0, 1);
    expect_counts("link-up with FEC requested", 1, 1, 1, 0, 0, 1);
    check_fec("link-up with FEC requested", 1'b1, 1'b1);
    hold_active(1000);
  endtask

  initial begin
    if (!$value$plusargs("per_mille=%d", per_mille)) per_mille = 0;
    debug = $test$plusargs("debug");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "main";
    // Training time limit of the specification, without sideband errors
    if (!$value$plusargs("train_limit=%d", train_limit)) train_limit = 60_000;
    corrupt_per_mille = 0;
    train_enable      = 1'b1;
    retrain_limit     = 4'd3;
    for (int s = 0; s < SIDES; s++) begin
      rst_n[s]            = 1'b0;
      sb_rx_clk[s]        = 1'b0;
      sb_rx_data[s]       = 1'b0;
      sw_retrain[s]       = 1'b0;
      clk_good[s]         = '1;
      rx_valid[s]         = '1;
      dead_lanes[s]       = '0;
      sweep_hang[s]       = 1'b0;
      wrong_half[s]       = 1'b0;
      dll_sweep_done[s]   = 1'b0;
      dll_lane_pass[s]    = '0;
      dll_retrain_req[s]  = 1'b0;
      align_done[s]       = 1'b0;
      align_lane_ok[s]    = '0;
      rx_lost_lock[s]     = 1'b0;
      rx_crc_burst[s]     = 1'b0;
      rp_timeout_burst[s] = 1'b0;
      sel_enable[s]       = 1'b1;
      dll_retrain_move[s] = 1'b0;
      rx_release_busy[s]  = 1'b0;
      pm_enable[s]        = 1'b1;
      pm_exit_blocks[s]   = 4'(PM_EXIT_DEFAULT);
      pm_retrain[s]       = 1'b0;
      fec_request[s]      = 1'b0;
      wire_idle[s]        = 100;
    end
    for (int s = 0; s < SIDES; s++) begin
      automatic int ss = s;
      fork
        dll_model(ss);
        align_model(ss);
      join_none
    end
    if (scenario == "pm") begin
      pm_stir_on = 1'b1;
      fork
        pm_stir();
      join_none
    end

    // Training from reset, the two dies released apart
    repeat (5) @(posedge clk);
    corrupt_per_mille = per_mille;
    offset = $urandom_range(3000);
    snapshot();
    rst_n[0] = 1'b1;
    repeat (offset) @(posedge clk);
    rst_n[1] = 1'b1;
    wait_active(train_limit, "initial", taken);
    for (int s = 0; s < SIDES; s++) expect_counts("initial", s, 1, 0, 0, 0, 1);
    for (int s = 0; s < SIDES; s++) begin
      `CHECK(retrain_cause[s] == RC_NONE, $sformatf(
             "side %0d: retrain cause %s before any retrain", s, retrain_cause[s].name()));
      `CHECK(n_lane_fail[s] == base_lane_fail[s], $sformatf(
             "side %0d: lane failure with every lane good", s));
    end
    hold_active(3000);

    case (scenario)
      "sel": run_sel_mode();
      "move": run_move_fail();
      "release": run_release_hold();
      "pm": run_pm();
      "fec": run_fec();
      default: run_main();
    endcase

    $display("RESULT late PARAM answers A=%0d B=%0d", n_param_late[0], n_param_late[1]);
    $display("RESULT REPAIR reports A=%0d B=%0d, map loads A=%0d B=%0d", n_repair_sent[0],
             n_repair_sent[1], n_fec_loads[0], n_fec_loads[1]);
    `CHECK(n_fec_loads[0] > 0 && n_fec_loads[1] > 0, "no map load checked");
    $display("RESULT checks=%0d", check_count);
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
`undef PULSE
