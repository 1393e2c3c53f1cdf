// ============================================================================
// tb_hsd_ltsm_bonded.sv : bonded training over real sidebands
// ============================================================================

`define CHECK(cond, text) \
  begin \
    check_count++; \
    if (!(cond)) fail(text); \
  end

`define PULSE(sig) \
  begin \
    sig <= 1'b1; \
    @(posedge clk); \
    sig <= 1'b0; \
  end

module tb_hsd_ltsm_bonded;
  import hsd_pkg::*;

  localparam int SIDES = 2;
  localparam int NUM_MODULES = 2;
  localparam int NUM_LANES = NUM_MODULES * NUM_PHY_LANES;
  localparam int SWEEP_CYCLES = NUM_CODES * (8 + 128);
  localparam int ALIGN_CYCLES = 4 * TBLOCK_WORDS + 40;
  localparam int FRAME_CYCLES = 60;
  localparam int TRAIN_LIMIT = 60_000;
  localparam int WATCHDOG = 3_000_000;

  // Report codes and payload fields of the specification
  localparam logic [3:0] CODE_CLOCK = 4'd1;
  localparam logic [3:0] CODE_SWEEP = 4'd3;
  localparam logic [3:0] CODE_REPAIR = 4'd5;
  localparam logic [3:0] CODE_PARAM = 4'd6;
  localparam int LOW_LSB = 4;
  localparam int HIGH_LSB = 23;
  localparam int FEC_BIT = 22;
  localparam int APART_BIT = 41;
  localparam int TX_HALF_BIT = 53;
  localparam int RX_HALF_BIT = 54;
  localparam int SEL_BIT = 55;
  localparam int TX_MODULES_LOW = 31;
  localparam int TX_MODULES_HIGH = 38;
  localparam int RX_MODULES_LOW = 45;
  localparam int RX_MODULES_HIGH = 52;
  localparam int POOL_BITS = 7;

  typedef logic [NUM_LANES-1:0] lanes_t;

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
  logic                          clk;
  logic                          rst_n            [SIDES];
  logic                          sb_tx_clk        [SIDES];
  logic                          sb_tx_data       [SIDES];
  logic                          sb_rx_clk        [SIDES];
  logic                          sb_rx_data       [SIDES];

  logic                          sw_retrain       [SIDES];
  phy_mask_t   [NUM_MODULES-1:0] clk_good         [SIDES];
  phy_mask_t   [NUM_MODULES-1:0] rx_valid         [SIDES];

  logic                          treq_valid       [SIDES];
  sb_payload_t                   treq_payload     [SIDES];
  logic                          treq_ready       [SIDES];
  logic                          trsp_valid       [SIDES];
  sb_payload_t                   trsp_payload     [SIDES];
  logic                          treq_fail        [SIDES];
  logic                          tind_valid       [SIDES];
  sb_payload_t                   tind_payload     [SIDES];
  logic                          tind_hello       [SIDES];
  logic                          tind_rsp_valid   [SIDES];
  sb_payload_t                   tind_rsp_payload [SIDES];
  logic                          rreq_fail        [SIDES];

  phy_mask_t   [NUM_MODULES-1:0] dll_lane_enable  [SIDES];
  logic                          dll_sweep_start  [SIDES];
  logic                          dll_sweep_done   [SIDES];
  phy_mask_t   [NUM_MODULES-1:0] dll_lane_pass    [SIDES];
  logic                          align_search     [SIDES];
  phy_mask_t   [NUM_MODULES-1:0] align_lane_enable[SIDES];
  logic                          align_done       [SIDES];
  phy_mask_t   [NUM_MODULES-1:0] align_lane_ok    [SIDES];
  logic                          map_load         [SIDES];
  phy_mask_t   [NUM_MODULES-1:0] map_tx_good      [SIDES];
  phy_mask_t   [NUM_MODULES-1:0] map_rx_good      [SIDES];
  logic                          map_tx_fec_req   [SIDES];
  logic                          map_rx_fec_req   [SIDES];
  logic                          map_tx_ok        [SIDES];
  logic                          map_rx_ok        [SIDES];
  logic                          map_tx_half      [SIDES];
  logic                          map_rx_half      [SIDES];
  logic        [NUM_MODULES-1:0] map_tx_modules   [SIDES];
  logic        [NUM_MODULES-1:0] map_rx_modules   [SIDES];
  logic                          rx_in_range      [SIDES];
  logic                          tx_in_range      [SIDES];
  tx_pattern_e                   tx_pattern       [SIDES];
  logic                          rx_framed        [SIDES];
  logic                          rp_replay_all    [SIDES];
  logic                          pool_load        [SIDES];
  pool_vec_t                     partner_pool     [SIDES];
  ltsm_state_e                   state            [SIDES];
  logic                          link_active      [SIDES];
  logic                          link_up          [SIDES];
  logic                          link_clear       [SIDES];
  logic                          evt_link_up      [SIDES];
  logic                          evt_train_fail   [SIDES];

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
        .o_evt_crc_err     (),
        .o_evt_retry       (),
        .o_evt_give_up     ()
    );

    hsd_ltsm #(
        .NUM_MODULES(NUM_MODULES)
    ) u_ltsm (
        .i_clk                    (clk),
        .i_rst_n                  (rst_n[s]),
        .i_train_enable           (1'b1),
        .i_sw_retrain             (sw_retrain[s]),
        .i_retrain_limit          (4'd3),
        .i_phy_clk_good           (clk_good[s]),
        .i_phy_rx_valid           (rx_valid[s]),
        .o_treq_valid             (treq_valid[s]),
        .o_treq_payload           (treq_payload[s]),
        .i_treq_ready             (treq_ready[s]),
        .i_trsp_valid             (trsp_valid[s]),
        .i_trsp_payload           (trsp_payload[s]),
        .i_treq_fail              (treq_fail[s]),
        .i_tind_valid             (tind_valid[s]),
        .i_tind_payload           (tind_payload[s]),
        .i_tind_hello             (tind_hello[s]),
        .o_tind_rsp_valid         (tind_rsp_valid[s]),
        .o_tind_rsp_payload       (tind_rsp_payload[s]),
        .i_rreq_fail              (rreq_fail[s]),
        .o_dll_lane_enable        (dll_lane_enable[s]),
        .o_dll_sweep_start        (dll_sweep_start[s]),
        .i_dll_sweep_done         (dll_sweep_done[s]),
        .i_dll_lane_pass          (dll_lane_pass[s]),
        .o_dll_track_en           (),
        .i_dll_retrain_req        (1'b0),
        .o_align_search           (align_search[s]),
        .o_align_lane_enable      (align_lane_enable[s]),
        .i_align_done             (align_done[s]),
        .i_align_lane_ok          (align_lane_ok[s]),
        .o_map_load               (map_load[s]),
        .o_map_tx_good            (map_tx_good[s]),
        .o_map_rx_good            (map_rx_good[s]),
        .i_fec_request            (1'b0),
        .o_map_tx_fec_request     (map_tx_fec_req[s]),
        .o_map_rx_fec_request     (map_rx_fec_req[s]),
        .i_map_tx_ok              (map_tx_ok[s]),
        .i_map_rx_ok              (map_rx_ok[s]),
        .i_map_tx_half            (map_tx_half[s]),
        .i_map_rx_half            (map_rx_half[s]),
        .i_map_tx_modules         (map_tx_modules[s]),
        .i_map_rx_modules         (map_rx_modules[s]),
        .i_rx_modules_in_range    (rx_in_range[s]),
        .o_map_tx_modules_in_range(tx_in_range[s]),
        .o_tx_pattern             (tx_pattern[s]),
        .i_rx_framed              (rx_framed[s]),
        .i_rx_lost_lock           (1'b0),
        .i_rx_crc_burst           (1'b0),
        .i_rp_timeout_burst       (1'b0),
        .o_rp_replay_all          (rp_replay_all[s]),
        .o_pool_load              (pool_load[s]),
        .o_partner_pool           (partner_pool[s]),
        .o_state                  (state[s]),
        .o_link_active            (link_active[s]),
        .o_link_up                (link_up[s]),
        .o_link_clear             (link_clear[s]),
        .o_evt_link_up            (evt_link_up[s]),
        .o_evt_link_down          (),
        .o_evt_retrain            (),
        .o_evt_train_fail         (evt_train_fail[s]),
        .o_evt_lane_fail          (),
        .o_retrain_cause          (),
        .i_sel_enable             (1'b1),
        .o_sel_mode               (),
        .i_dll_retrain_move       (1'b0),
        .i_rx_release_busy        (1'b0),
        .i_pm_enable              (1'b0),
        .i_pm_exit_blocks         ('0),
        .i_pm_retrain             (1'b0),
        .o_pm_partner_support     (),
        .o_pm_partner_blocks      ()
    );
  end

  // Sideband wires
  always @(posedge clk) begin
    for (int d = 0; d < SIDES; d++) begin
      sb_rx_clk[1-d]  <= sb_tx_clk[d];
      sb_rx_data[1-d] <= sb_tx_data[d];
    end
  end

  // --------------------------------------------------------------------------
  // Stand-ins for eye training and alignment
  // --------------------------------------------------------------------------
  // Lanes without a clock at a receiver, and lanes whose eye fails toward it
  lanes_t no_clock[SIDES];
  lanes_t dead    [SIDES];

  task automatic dll_model(input int s);
    forever begin
      @(posedge clk);
      if (rst_n[s] && dll_sweep_start[s]) begin
        for (int c = 0; c < SWEEP_CYCLES; c++) begin
          @(posedge clk);
          if (!rst_n[s] || dll_sweep_start[s] || state[s] != LT_DLL_TRAIN) break;
        end
        if (rst_n[s] && state[s] == LT_DLL_TRAIN) begin
          dll_lane_pass[s]  <= dll_lane_enable[s] & ~dead[s];
          dll_sweep_done[s] <= 1'b1;
          @(posedge clk);
          dll_sweep_done[s] <= 1'b0;
        end
      end
    end
  endtask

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
          else run = 0;
        end
        if (rst_n[s] && state[s] == LT_ALIGN) begin
          align_lane_ok[s] <= align_lane_enable[s];
          align_done[s]    <= 1'b1;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Map model
  // --------------------------------------------------------------------------
  // Each module is judged by the single-module rule without FEC: full with
  // 16 good lanes, half with 8 good lanes among lanes 0 to 8 or 9 to 17.
  // The bonded map takes 32 lanes, then 16 on one module, then 8, with
  // module 0 first, and 32 lanes only with the modules in range.
  typedef struct packed {
    logic       ok;
    logic       half;
    logic [1:0] modules;
  } map_t;

  function automatic map_t bonded_map(input lanes_t good, input bit in_range);
    map_t map;
    bit   full[NUM_MODULES];
    bit   half[NUM_MODULES];
    for (int m = 0; m < NUM_MODULES; m++) begin
      phy_mask_t module_good;
      module_good = good[m*NUM_PHY_LANES+:NUM_PHY_LANES];
      full[m] = $countones(module_good) >= NUM_DATA_LANES;
      half[m] = ($countones(module_good[8:0]) >= NUM_HALF_LANES) ||
          ($countones(module_good[17:9]) >= NUM_HALF_LANES);
    end
    map = '0;
    if (in_range && full[0] && full[1]) map = '{ok: 1'b1, half: 1'b0, modules: 2'b11};
    else if (full[0]) map = '{ok: 1'b1, half: 1'b0, modules: 2'b01};
    else if (full[1]) map = '{ok: 1'b1, half: 1'b0, modules: 2'b10};
    else if (half[0]) map = '{ok: 1'b1, half: 1'b1, modules: 2'b01};
    else if (half[1]) map = '{ok: 1'b1, half: 1'b1, modules: 2'b10};
    return map;
  endfunction

  // Faults of the map results given to a side
  bit   wrong_tx_half   [SIDES];
  bit   wrong_rx_half   [SIDES];
  bit   wrong_tx_modules[SIDES];
  bit   wrong_rx_modules[SIDES];
  map_t tx_map          [SIDES];
  map_t rx_map          [SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n[s]) begin
        map_tx_ok[s]      <= 1'b0;
        map_rx_ok[s]      <= 1'b0;
        map_tx_half[s]    <= 1'b0;
        map_rx_half[s]    <= 1'b0;
        map_tx_modules[s] <= '0;
        map_rx_modules[s] <= '0;
      end else if (map_load[s]) begin
        map_t tx;
        map_t rx;
        tx = bonded_map(map_tx_good[s], tx_in_range[s]);
        rx = bonded_map(map_rx_good[s], rx_in_range[s]);
        tx_map[s] = tx;
        rx_map[s] = rx;
        map_tx_ok[s] <= tx.ok;
        map_rx_ok[s] <= rx.ok;
        map_tx_half[s] <= tx.half ^ wrong_tx_half[s];
        map_rx_half[s] <= rx.half ^ wrong_rx_half[s];
        // A wrong module set swaps the module of a one-module link, or
        // turns 32 lanes into module 0 alone
        map_tx_modules[s] <= wrong_tx_modules[s] ? ((tx.modules == 2'b01) ? 2'b10 : 2'b01)
                                                 : tx.modules;
        map_rx_modules[s] <= wrong_rx_modules[s] ? ((rx.modules == 2'b01) ? 2'b10 : 2'b01)
                                                 : rx.modules;
      end
    end
  end

  int flit_run[SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (tx_pattern[1-s] == PAT_FLIT) flit_run[s]++;
      else flit_run[s] = 0;
      rx_framed[s] <= (state[s] == LT_ACTIVE) && (flit_run[s] > FRAME_CYCLES);
    end
  end

  // --------------------------------------------------------------------------
  // Expected reports
  // --------------------------------------------------------------------------
  function automatic lanes_t flat(input phy_mask_t [NUM_MODULES-1:0] set);
    return lanes_t'(set);
  endfunction

  function automatic lanes_t found_lanes(input int s);
    return ~no_clock[s];
  endfunction

  function automatic lanes_t good_lanes(input int s);
    return ~no_clock[s] & ~dead[s];
  endfunction

  function automatic logic [1:0] modules_code(input logic [1:0] in_use);
    case (in_use)
      2'b11:   return 2'd2;
      2'b10:   return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [5:0] own_pool_code(input int c);
    pool_vec_t pools;
    pools = default_pools();
    return 6'(pools[c] / POOL_UNIT);
  endfunction

  // Lanes 0 to 17 in bits 21:4 and lanes 18 to 35 in bits 40:23
  task automatic check_lanes(input int s, input string name, input sb_payload_t payload,
                             input lanes_t expected);
    `CHECK(
        payload[LOW_LSB+:NUM_PHY_LANES] == expected[NUM_PHY_LANES-1:0]
               && payload[HIGH_LSB+:NUM_PHY_LANES] == expected[NUM_LANES-1:NUM_PHY_LANES],
        $sformatf("side %0d: %s report %h, expected lanes %h", s, name, payload, expected));
  endtask

  int n_reports[SIDES][4];
  int n_param_bit6[SIDES];
  int n_apart_sent[SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (rst_n[s] && treq_valid[s] && treq_ready[s]) begin
        sb_payload_t payload;
        payload = treq_payload[s];
        case (payload[3:0])
          CODE_CLOCK: begin
            check_lanes(s, "CLOCK", payload, found_lanes(s));
            `CHECK(!payload[FEC_BIT] && payload[SB_PAYLOAD_W-1:APART_BIT] == '0, $sformatf(
                   "side %0d: CLOCK report %h has bits outside the lane fields", s, payload));
            n_reports[s][0]++;
          end
          CODE_SWEEP: begin
            check_lanes(s, "SWEEP", payload, good_lanes(s));
            `CHECK(!payload[FEC_BIT] && payload[SB_PAYLOAD_W-1:APART_BIT] == '0, $sformatf(
                   "side %0d: SWEEP report %h has bits outside the lane fields", s, payload));
            n_reports[s][1]++;
          end
          CODE_REPAIR: begin
            check_lanes(s, "REPAIR", payload, good_lanes(s));
            `CHECK(
                payload[APART_BIT] == !rx_in_range[s] && !payload[FEC_BIT]
                       && payload[SB_PAYLOAD_W-1:APART_BIT+1] == '0,
                $sformatf(
                "side %0d: REPAIR report %h, expected apart %0b", s, payload, !rx_in_range[s]));
            if (payload[APART_BIT]) n_apart_sent[s]++;
            n_reports[s][2]++;
          end
          CODE_PARAM: begin
            logic [1:0] tx_code;
            logic [1:0] rx_code;
            tx_code = {payload[TX_MODULES_HIGH], payload[TX_MODULES_LOW]};
            rx_code = {payload[RX_MODULES_HIGH], payload[RX_MODULES_LOW]};
            `CHECK(
                payload[TX_HALF_BIT] == map_tx_half[s] && payload[RX_HALF_BIT] == map_rx_half[s]
                       && payload[SEL_BIT],
                $sformatf(
                "side %0d: PARAM report %h, expected half widths tx %0b rx %0b",
                s,
                payload,
                map_tx_half[s],
                map_rx_half[s]
                ));
            `CHECK(tx_code == modules_code(map_tx_modules[s]) && rx_code == modules_code(
                   map_rx_modules[s]), $sformatf(
                   "side %0d: PARAM modules tx %0d rx %0d, expected %0d and %0d",
                   s,
                   tx_code,
                   rx_code,
                   modules_code(
                       map_tx_modules[s]
                   ),
                   modules_code(
                       map_rx_modules[s]
                   )
                   ));
            for (int c = 0; c < NUM_CLASSES; c++) begin
              logic [POOL_BITS-1:0] code;
              code = payload[LOW_LSB+c*POOL_BITS+:POOL_BITS];
              `CHECK(code[5:0] == own_pool_code(c) && (c >= 3 || !code[6]), $sformatf(
                     "side %0d: PARAM pool code %0d of class %0d, expected %0d",
                     s,
                     code,
                     c,
                     own_pool_code(
                         c
                     )
                     ));
              if (code[6]) n_param_bit6[s]++;
            end
            n_reports[s][3]++;
          end
          default: ;
        endcase
      end
    end
  end

  // Map inputs at every map load: the partner's reported set and apart flag
  // drive the transmit map, the own set and range flag the receive map
  int n_map_loads[SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (rst_n[s] && map_load[s]) begin
        `CHECK(flat(map_rx_good[s]) == good_lanes(s) && flat(map_tx_good[s]) == good_lanes(1 - s),
               $sformatf(
               "side %0d: map load with good sets rx %h tx %h, expected %h and %h",
               s,
               flat(
                   map_rx_good[s]
               ),
               flat(
                   map_tx_good[s]
               ),
               good_lanes(
                   s
               ),
               good_lanes(
                   1 - s
               )
               ));
        `CHECK(tx_in_range[s] == rx_in_range[1-s], $sformatf(
               "side %0d: transmit map in range %0b, partner receiver in range %0b",
               s,
               tx_in_range[s],
               rx_in_range[1-s]
               ));
        n_map_loads[s]++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  int          n_link_up   [SIDES];
  int          n_clear     [SIDES];
  int          n_replay    [SIDES];
  int          n_pool_load [SIDES];
  int          n_param_fail[SIDES];
  int          n_other_fail[SIDES];
  ltsm_state_e state_prev  [SIDES];

  always @(posedge clk) begin
    cycle++;
    for (int s = 0; s < SIDES; s++) begin
      if (rst_n[s]) begin
        if (evt_link_up[s]) n_link_up[s]++;
        if (link_clear[s]) n_clear[s]++;
        if (rp_replay_all[s]) n_replay[s]++;
        if (pool_load[s]) begin
          n_pool_load[s]++;
          `CHECK(partner_pool[s] == default_pools(), $sformatf(
                 "side %0d: partner pools %p", s, partner_pool[s]));
        end
        // The failure event follows the cycle of the failing state
        if (evt_train_fail[s] && state_prev[s] == LT_PARAM) n_param_fail[s]++;
        else if (evt_train_fail[s]) n_other_fail[s]++;
        state_prev[s] = state[s];
      end
    end
  end

  int base_link_up[SIDES];
  int base_clear  [SIDES];
  int base_replay [SIDES];
  int base_pool   [SIDES];
  int base_pfail  [SIDES];

  function automatic void snapshot();
    for (int s = 0; s < SIDES; s++) begin
      base_link_up[s] = n_link_up[s];
      base_clear[s]   = n_clear[s];
      base_replay[s]  = n_replay[s];
      base_pool[s]    = n_pool_load[s];
      base_pfail[s]   = n_param_fail[s];
    end
  endfunction

  task automatic wait_active(input int limit, input string phase);
    int start;
    start = cycle;
    while (!(link_active[0] && link_active[1]) && (cycle - start < limit)) @(posedge clk);
    `CHECK(link_active[0] && link_active[1], $sformatf(
           "%s: not active after %0d cycles", phase, cycle - start));
    $display("RESULT %s active after %0d cycles", phase, cycle - start);
    repeat (2) @(posedge clk);
  endtask

  task automatic retrain(input int s, input string phase);
    `PULSE(sw_retrain[s])
    while (link_active[0] && link_active[1]) @(posedge clk);
    wait_active(TRAIN_LIMIT, phase);
  endtask

  // A retrain keeps the link: one replay on each side, no clear, no reload
  task automatic expect_kept(input string phase);
    for (int s = 0; s < SIDES; s++) begin
      `CHECK(
          n_link_up[s] - base_link_up[s] == 1 && n_replay[s] - base_replay[s] == 1
                 && n_clear[s] == base_clear[s] && n_pool_load[s] == base_pool[s],
          $sformatf(
          "%s: side %0d link-ups %0d replays %0d clears %0d pool loads %0d",
          phase,
          s,
          n_link_up[s] - base_link_up[s],
          n_replay[s] - base_replay[s],
          n_clear[s] - base_clear[s],
          n_pool_load[s] - base_pool[s]
          ));
    end
  endtask

  // Map outcome of each direction after a training
  task automatic expect_maps(input string phase, input int s, input bit tx_half,
                             input logic [1:0] tx_modules, input bit rx_half,
                             input logic [1:0] rx_modules);
    `CHECK(
        map_tx_ok[s] && map_tx_half[s] == tx_half && map_tx_modules[s] == tx_modules
               && map_rx_ok[s] && map_rx_half[s] == rx_half && map_rx_modules[s] == rx_modules,
        $sformatf(
        "%s: side %0d maps tx half %0b modules %b, rx half %0b modules %b",
        phase,
        s,
        map_tx_half[s],
        map_tx_modules[s],
        map_rx_half[s],
        map_rx_modules[s]));
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  // Lane sets: module 0 of A's receiver loses three lanes, so A receives on
  // module 1 alone, and lanes 20 and 33 fail toward B, which keeps 32 lanes.
  task automatic run_lanes();
    snapshot();
    dead[0] = lanes_t'(1) << 2 | lanes_t'(1) << 9 | lanes_t'(1) << 14;
    dead[1] = lanes_t'(1) << 20 | lanes_t'(1) << 33;
    retrain(0, "module 0 of A lost");
    expect_kept("module 0 of A lost");
    expect_maps("module 0 of A lost", 0, 1'b0, 2'b11, 1'b0, 2'b10);
    expect_maps("module 0 of A lost", 1, 1'b0, 2'b10, 1'b0, 2'b11);

    // A lane without its clock at B leaves module 1 of B's receiver short
    snapshot();
    no_clock[1] = lanes_t'(1) << 27;
    retrain(1, "lane 27 without clock at B");
    expect_kept("lane 27 without clock at B");
    expect_maps("lane 27 without clock at B", 0, 1'b0, 2'b01, 1'b0, 2'b10);
    expect_maps("lane 27 without clock at B", 1, 1'b0, 2'b10, 1'b0, 2'b01);

    // Both modules of A's receiver down to half width: 8 lanes on module 0
    snapshot();
    dead[0] = '0;
    for (int l = 9; l < 18; l++) dead[0][l] = 1'b1;
    for (int l = 27; l < 36; l++) dead[0][l] = 1'b1;
    retrain(0, "A at 8 lanes");
    expect_kept("A at 8 lanes");
    expect_maps("A at 8 lanes", 0, 1'b0, 2'b01, 1'b1, 2'b01);
    expect_maps("A at 8 lanes", 1, 1'b1, 2'b01, 1'b0, 2'b01);
    dead[0]     = '0;
    dead[1]     = '0;
    no_clock[1] = '0;
    snapshot();
    retrain(1, "all lanes back");
    expect_kept("all lanes back");
    for (int s = 0; s < SIDES; s++) expect_maps("all lanes back", s, 1'b0, 2'b11, 1'b0, 2'b11);
  endtask

  // The apart flag of each receiver reaches the partner's transmit map
  task automatic run_apart();
    for (int k = 0; k < 3; k++) begin
      string phase;
      rx_in_range[0] = (k == 1);
      rx_in_range[1] = (k == 0);
      phase = $sformatf("apart at A %0b B %0b", !rx_in_range[0], !rx_in_range[1]);
      snapshot();
      retrain(k % SIDES, phase);
      expect_kept(phase);
      for (int s = 0; s < SIDES; s++) begin
        logic [1:0] rx_modules;
        logic [1:0] tx_modules;
        rx_modules = rx_in_range[s] ? 2'b11 : 2'b01;
        tx_modules = rx_in_range[1-s] ? 2'b11 : 2'b01;
        expect_maps(phase, s, 1'b0, tx_modules, 1'b0, rx_modules);
      end
    end
    rx_in_range[0] = 1'b1;
    rx_in_range[1] = 1'b1;
    snapshot();
    retrain(0, "modules in range");
    expect_kept("modules in range");
  endtask

  // Each width or module field given wrong to A fails the PARAM step, and
  // the link returns once the fault is gone
  task automatic run_param_fail();
    // A receives on module 1 alone, so its module sets are 1 and 2
    dead[0] = lanes_t'(1) << 2 | lanes_t'(1) << 9 | lanes_t'(1) << 14;
    snapshot();
    retrain(1, "A on module 1");
    expect_kept("A on module 1");
    for (int fault = 0; fault < 4; fault++) begin
      string names[4] = '{"transmit width", "receive width", "transmit modules", "receive modules"};
      string phase;
      int start;
      phase = {"wrong ", names[fault]};
      wrong_tx_half[0]    = (fault == 0);
      wrong_rx_half[0]    = (fault == 1);
      wrong_tx_modules[0] = (fault == 2);
      wrong_rx_modules[0] = (fault == 3);
      snapshot();
      `PULSE(sw_retrain[fault%SIDES])
      while (link_active[0] || link_active[1]) @(posedge clk);
      start = cycle;
      while (n_param_fail[0] + n_param_fail[1] - base_pfail[0] - base_pfail[1] < 2
             && cycle - start < 4 * TRAIN_LIMIT) begin
        @(posedge clk);
        `CHECK(!link_active[0] && !link_active[1], $sformatf("%s: link active", phase));
      end
      `CHECK(n_param_fail[0] + n_param_fail[1] - base_pfail[0] - base_pfail[1] >= 2, $sformatf(
             "%s: PARAM failures A=%0d B=%0d",
             phase,
             n_param_fail[0] - base_pfail[0],
             n_param_fail[1] - base_pfail[1]
             ));
      for (int s = 0; s < SIDES; s++) begin
        `CHECK(n_link_up[s] == base_link_up[s], $sformatf("%s: side %0d reached link-up", phase, s
               ));
      end
      $display("RESULT %s: PARAM failures A=%0d B=%0d", phase, n_param_fail[0] - base_pfail[0],
               n_param_fail[1] - base_pfail[1]);
      wrong_tx_half[0]    = 1'b0;
      wrong_rx_half[0]    = 1'b0;
      wrong_tx_modules[0] = 1'b0;
      wrong_rx_modules[0] = 1'b0;
      wait_active(4 * TRAIN_LIMIT, {phase, " removed"});
      expect_maps({phase, " removed"}, 0, 1'b0, 2'b11, 1'b0, 2'b10);
    end
    dead[0] = '0;
  endtask

  initial begin
    string scenario;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "lanes";
    for (int s = 0; s < SIDES; s++) begin
      rst_n[s]            = 1'b0;
      sb_rx_clk[s]        = 1'b0;
      sb_rx_data[s]       = 1'b0;
      sw_retrain[s]       = 1'b0;
      clk_good[s]         = '1;
      rx_valid[s]         = '1;
      no_clock[s]         = '0;
      dead[s]             = '0;
      dll_sweep_done[s]   = 1'b0;
      dll_lane_pass[s]    = '0;
      align_done[s]       = 1'b0;
      align_lane_ok[s]    = '0;
      rx_in_range[s]      = 1'b1;
      wrong_tx_half[s]    = 1'b0;
      wrong_rx_half[s]    = 1'b0;
      wrong_tx_modules[s] = 1'b0;
      wrong_rx_modules[s] = 1'b0;
    end
    for (int s = 0; s < SIDES; s++) begin
      automatic int ss = s;
      fork
        dll_model(ss);
        align_model(ss);
      join_none
    end

    // Clock inputs follow the lanes without a clock
    fork
      forever begin
        @(posedge clk);
        for (int s = 0; s < SIDES; s++) clk_good[s] <= ~no_clock[s];
      end
    join_none

    repeat (5) @(posedge clk);
    snapshot();
    rst_n[0] = 1'b1;
    repeat ($urandom_range(3000)) @(posedge clk);
    rst_n[1] = 1'b1;
    wait_active(TRAIN_LIMIT, "initial");
    for (int s = 0; s < SIDES; s++) begin
      `CHECK(n_pool_load[s] - base_pool[s] == 1, $sformatf("side %0d: no pool load", s));
      expect_maps("initial", s, 1'b0, 2'b11, 1'b0, 2'b11);
    end

    // At 32 lanes the modules of both directions set bit 6 of classes 4 and
    // 6, and the pool check of a retrain must pass on the lower six bits
    snapshot();
    retrain(0, "retrain at 32 lanes");
    expect_kept("retrain at 32 lanes");

    case (scenario)
      "apart": run_apart();
      "param": run_param_fail();
      default: run_lanes();
    endcase

    for (int s = 0; s < SIDES; s++) begin
      `CHECK(
          n_reports[s][0] > 0 && n_reports[s][1] > 0 && n_reports[s][2] > 0
                 && n_reports[s][3] > 0 && n_param_bit6[s] > 0 && n_map_loads[s] > 0,
          $sformatf(
          "side %0d: reports CLOCK %0d SWEEP %0d REPAIR %0d PARAM %0d, bit 6 %0d, map loads %0d",
          s,
          n_reports[s][0],
          n_reports[s][1],
          n_reports[s][2],
          n_reports[s][3],
          n_param_bit6[s],
          n_map_loads[s]
          ));
      if (scenario == "apart") begin
        `CHECK(n_apart_sent[s] > 0, $sformatf("side %0d: no REPAIR report with the apart flag", s));
      end
      `CHECK(n_other_fail[s] == 0 || scenario == "param", $sformatf(
             "side %0d: %0d training failures outside PARAM", s, n_other_fail[s]));
    end
    $display("RESULT REPAIR reports with apart A=%0d B=%0d", n_apart_sent[0], n_apart_sent[1]);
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
