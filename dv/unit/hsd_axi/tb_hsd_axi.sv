// ============================================================================
// tb_hsd_axi.sv : two AXI units joined by a chunk channel
// ============================================================================

module tb_hsd_axi #(
    parameter int ID_W   = 8,
    parameter int USER_W = 0
);
  import hsd_pkg::*;
  import hsd_axi_tb_pkg::*;

  localparam int NUM_DIES = 2;
  localparam int USER_PW = (USER_W > 0) ? USER_W : 1;
  localparam int LATENCY = 12;

  // ==========================================================================
  // Clock, knobs and link state
  // ==========================================================================

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned                    txns = 400;
  int unsigned                    max_cycles = 400000;
  int unsigned                    up_delay = 200;
  int unsigned                    take_pct = 90;
  int unsigned                    gnt_pct = 80;
  int unsigned                    retrain_pm = 0;
  int unsigned                    down_pm = 0;
  int unsigned                    down_at = 0;
  int unsigned                    junk_pct = 10;
  int unsigned                    min_rate_pm = 0;
  int unsigned                    down_max = 400;
  longint unsigned                cycle;

  logic            [NUM_DIES-1:0] rst_n;
  logic                           link_up;
  logic                           link_active;
  logic            [NUM_DIES-1:0] link_clear;
  int unsigned                    reset_pm = 0;
  int unsigned                    reset_at = 0;
  int unsigned                    reset_die = 0;
  int unsigned                    reset_left = 0;
  int unsigned                    resets;
  int unsigned                    retrain_cycles;
  int unsigned                    downs;
  int unsigned                    first_lead = 0;
  int unsigned                    fabric_lead = 0;
  int unsigned                    lead_left;
  int unsigned                    lead_die;
  logic            [NUM_DIES-1:0] fabric_rst;
  int unsigned                    early_shown         [NUM_DIES];

  // ==========================================================================
  // Devices
  // ==========================================================================

  hsd_axi_tb_if sub_if0 (.clk(clk));
  hsd_axi_tb_if sub_if1 (.clk(clk));
  hsd_axi_tb_if mgr_if0 (.clk(clk));
  hsd_axi_tb_if mgr_if1 (.clk(clk));

  logic       [NUM_DIES-1:0]                      egr_valid;
  logic       [NUM_DIES-1:0]                      egr_more;
  logic       [NUM_DIES-1:0][2:0]                 egr_count;
  chunk_t     [NUM_DIES-1:0]                      egr_slots;
  logic       [NUM_DIES-1:0]                      egr_take;
  logic       [NUM_DIES-1:0]                      egr_short;
  logic       [NUM_DIES-1:0]                      ing_valid;
  chunk_tag_e [NUM_DIES-1:0]                      ing_tag;
  logic       [NUM_DIES-1:0]                      ing_short;
  chunk_t     [NUM_DIES-1:0]                      ing_chunk;
  logic       [NUM_DIES-1:0][1:0]                 cred_req_valid;
  logic       [NUM_DIES-1:0][1:0][CRED_REQ_W-1:0] cred_req_slots;
  logic       [NUM_DIES-1:0][1:0]                 cred_gnt;
  logic       [NUM_DIES-1:0][1:0][CRED_RET_W-1:0] cred_ret;
  logic       [NUM_DIES-1:0]                      evt_discard;

  `define HSD_AXI_DUT(D, SUB, MGR) \
  hsd_axi #( \
    .AXI_ID_W   (ID_W), \
    .AXI_USER_W (USER_W) \
  ) u_dut``D ( \
    .i_clk            (clk), \
    .i_rst_n          (rst_n[D]), \
    .i_s_axi_awid     (SUB.awid[ID_W-1:0]), \
    .i_s_axi_awaddr   (SUB.awaddr), \
    .i_s_axi_awlen    (SUB.awlen), \
    .i_s_axi_awsize   (SUB.awsize), \
    .i_s_axi_awburst  (SUB.awburst), \
    .i_s_axi_awlock   (SUB.awlock), \
    .i_s_axi_awcache  (SUB.awcache), \
    .i_s_axi_awprot   (SUB.awprot), \
    .i_s_axi_awqos    (SUB.awqos), \
    .i_s_axi_awregion (SUB.awregion), \
    .i_s_axi_awuser   (SUB.awuser[USER_PW-1:0]), \
    .i_s_axi_awvalid  (SUB.awvalid), \
    .o_s_axi_awready  (SUB.awready), \
    .i_s_axi_wdata    (SUB.wdata), \
    .i_s_axi_wstrb    (SUB.wstrb), \
    .i_s_axi_wlast    (SUB.wlast), \
    .i_s_axi_wvalid   (SUB.wvalid), \
    .o_s_axi_wready   (SUB.wready), \
    .o_s_axi_bid      (SUB.bid[ID_W-1:0]), \
    .o_s_axi_bresp    (SUB.bresp), \
    .o_s_axi_bvalid   (SUB.bvalid), \
    .i_s_axi_bready   (SUB.bready), \
    .i_s_axi_arid     (SUB.arid[ID_W-1:0]), \
    .i_s_axi_araddr   (SUB.araddr), \
    .i_s_axi_arlen    (SUB.arlen), \
    .i_s_axi_arsize   (SUB.arsize), \
    .i_s_axi_arburst  (SUB.arburst), \
    .i_s_axi_arlock   (SUB.arlock), \
    .i_s_axi_arcache  (SUB.arcache), \
    .i_s_axi_arprot   (SUB.arprot), \
    .i_s_axi_arqos    (SUB.arqos), \
    .i_s_axi_arregion (SUB.arregion), \
    .i_s_axi_aruser   (SUB.aruser[USER_PW-1:0]), \
    .i_s_axi_arvalid  (SUB.arvalid), \
    .o_s_axi_arready  (SUB.arready), \
    .o_s_axi_rid      (SUB.rid[ID_W-1:0]), \
    .o_s_axi_rdata    (SUB.rdata), \
    .o_s_axi_rresp    (SUB.rresp), \
    .o_s_axi_rlast    (SUB.rlast), \
    .o_s_axi_rvalid   (SUB.rvalid), \
    .i_s_axi_rready   (SUB.rready), \
    .o_m_axi_awid     (MGR.awid[ID_W-1:0]), \
    .o_m_axi_awaddr   (MGR.awaddr), \
    .o_m_axi_awlen    (MGR.awlen), \
    .o_m_axi_awsize   (MGR.awsize), \
    .o_m_axi_awburst  (MGR.awburst), \
    .o_m_axi_awlock   (MGR.awlock), \
    .o_m_axi_awcache  (MGR.awcache), \
    .o_m_axi_awprot   (MGR.awprot), \
    .o_m_axi_awqos    (MGR.awqos), \
    .o_m_axi_awregion (MGR.awregion), \
    .o_m_axi_awuser   (MGR.awuser[USER_PW-1:0]), \
    .o_m_axi_awvalid  (MGR.awvalid), \
    .i_m_axi_awready  (MGR.awready), \
    .o_m_axi_wdata    (MGR.wdata), \
    .o_m_axi_wstrb    (MGR.wstrb), \
    .o_m_axi_wlast    (MGR.wlast), \
    .o_m_axi_wvalid   (MGR.wvalid), \
    .i_m_axi_wready   (MGR.wready), \
    .i_m_axi_bid      (MGR.bid[ID_W-1:0]), \
    .i_m_axi_bresp    (MGR.bresp), \
    .i_m_axi_bvalid   (MGR.bvalid), \
    .o_m_axi_bready   (MGR.bready), \
    .o_m_axi_arid     (MGR.arid[ID_W-1:0]), \
    .o_m_axi_araddr   (MGR.araddr), \
    .o_m_axi_arlen    (MGR.arlen), \
    .o_m_axi_arsize   (MGR.arsize), \
    .o_m_axi_arburst  (MGR.arburst), \
    .o_m_axi_arlock   (MGR.arlock), \
    .o_m_axi_arcache  (MGR.arcache), \
    .o_m_axi_arprot   (MGR.arprot), \
    .o_m_axi_arqos    (MGR.arqos), \
    .o_m_axi_arregion (MGR.arregion), \
    .o_m_axi_aruser   (MGR.aruser[USER_PW-1:0]), \
    .o_m_axi_arvalid  (MGR.arvalid), \
    .i_m_axi_arready  (MGR.arready), \
    .i_m_axi_rid      (MGR.rid[ID_W-1:0]), \
    .i_m_axi_rdata    (MGR.rdata), \
    .i_m_axi_rresp    (MGR.rresp), \
    .i_m_axi_rlast    (MGR.rlast), \
    .i_m_axi_rvalid   (MGR.rvalid), \
    .o_m_axi_rready   (MGR.rready), \
    .i_link_up        (link_up), \
    .i_link_active    (link_active), \
    .i_link_clear     (link_clear[D]), \
    .o_egr_valid      (egr_valid[D]), \
    .o_egr_more       (egr_more[D]), \
    .o_egr_count      (egr_count[D]), \
    .o_egr_slots      (egr_slots[D]), \
    .i_egr_take       (egr_take[D]), \
    .i_egr_short      (egr_short[D]), \
    .i_ing_valid      (ing_valid[D]), \
    .i_ing_tag        (ing_tag[D]), \
    .i_ing_short      (ing_short[D]), \
    .i_ing_chunk      (ing_chunk[D]), \
    .o_cred_req_valid (cred_req_valid[D]), \
    .o_cred_req_slots (cred_req_slots[D]), \
    .i_cred_gnt       (cred_gnt[D]), \
    .o_cred_ret       (cred_ret[D]), \
    .o_evt_discard    (evt_discard[D]) \
  );

  `HSD_AXI_DUT(0, sub_if0, mgr_if0)
  `HSD_AXI_DUT(1, sub_if1, mgr_if1)

  // Packer: the testbench keeps its own count of the slots at hand. Four are
  // written whenever four are at hand, and fewer only in a cycle in which no
  // slot was generated.
  int unsigned pack_hand  [NUM_DIES];
  int unsigned pack_expect[NUM_DIES];
  bit          pack_armed [NUM_DIES];

  function automatic void pack_step(input int d, input bit clear, input bit advance,
                                    input int unsigned generated, input bit out_valid,
                                    input int unsigned out_count);
    int unsigned at_hand;
    if (pack_armed[d]) begin
      check(out_valid == (pack_expect[d] != 0) && (!out_valid || out_count == pack_expect[d]),
            $sformatf(
            "die%0d: packer wrote %0d slots, expected %0d",
            d,
            out_valid ? out_count : 0,
            pack_expect[d]
            ));
    end
    pack_armed[d] = 1'b0;
    if (clear) begin
      pack_hand[d] = 0;
    end else if (advance) begin
      at_hand = pack_hand[d] + generated;
      if (at_hand >= SLOTS_PER_CHUNK) pack_expect[d] = SLOTS_PER_CHUNK;
      else if (generated == 0) pack_expect[d] = at_hand;
      else pack_expect[d] = 0;
      pack_hand[d]  = at_hand - pack_expect[d];
      pack_armed[d] = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    pack_step(0, rst_n[0] !== 1'b1 || link_clear[0] !== 1'b0, u_dut0.u_egress.advance === 1'b1,
              u_dut0.u_egress.gen_count, u_dut0.u_egress.out_valid_r, u_dut0.u_egress.out_count_r);
    pack_step(1, rst_n[1] !== 1'b1 || link_clear[1] !== 1'b0, u_dut1.u_egress.advance === 1'b1,
              u_dut1.u_egress.gen_count, u_dut1.u_egress.out_valid_r, u_dut1.u_egress.out_count_r);
  end

  // Bits above the design's widths read as zero
  if (ID_W < 8) begin : g_id_pad
    assign sub_if0.bid[7:ID_W]  = '0;
    assign sub_if0.rid[7:ID_W]  = '0;
    assign sub_if1.bid[7:ID_W]  = '0;
    assign sub_if1.rid[7:ID_W]  = '0;
    assign mgr_if0.awid[7:ID_W] = '0;
    assign mgr_if0.arid[7:ID_W] = '0;
    assign mgr_if1.awid[7:ID_W] = '0;
    assign mgr_if1.arid[7:ID_W] = '0;
  end
  if (USER_PW < 8) begin : g_user_pad
    assign mgr_if0.awuser[7:USER_PW] = '0;
    assign mgr_if0.aruser[7:USER_PW] = '0;
    assign mgr_if1.awuser[7:USER_PW] = '0;
    assign mgr_if1.aruser[7:USER_PW] = '0;
  end

  // ==========================================================================
  // Chunk channel and credit stand-in
  // ==========================================================================

  typedef struct {
    chunk_t          slots;
    logic            short_chunk;
    longint unsigned due;
  } flight_t;

  flight_t         pipe        [NUM_DIES] [$];
  int              avail       [NUM_DIES] [2];
  int              pool        [       2];
  longint unsigned slots_sent  [NUM_DIES];
  longint unsigned chunks_taken[NUM_DIES];
  int unsigned     discards    [NUM_DIES];

  // Stream monitor: packet boundaries and AW ahead of its W data
  int              mon_rem     [NUM_DIES];
  int              mon_aw      [NUM_DIES];
  int              mon_wlast   [NUM_DIES];

  initial begin
    pool[CLS_AXI_WR] = POOL_AXI_WR;
    pool[CLS_AXI_RD] = POOL_AXI_RD;
  end

  function automatic void monitor_slot(int d, slot_t slot);
    if (mon_rem[d] != 0) begin
      mon_rem[d]--;
      slots_sent[d]++;
    end else if (slot != NOP_SLOT) begin
      slots_sent[d]++;
      mon_rem[d] = int'(slot[10:4]);
      case (slot[3:0])
        4'd1: mon_aw[d]++;
        4'd3: begin
          check(mon_aw[d] > mon_wlast[d], $sformatf(
                "die%0d stream: W segment ahead of its AW packet", d));
          if (slot[15]) mon_wlast[d]++;
        end
        4'd2, 4'd4, 4'd5: ;
        default: fail($sformatf("die%0d stream: unknown packet type %0d", d, slot[3:0]));
      endcase
    end
  endfunction

  function automatic void channel_sample();
    for (int d = 0; d < NUM_DIES; d++) begin
      if (evt_discard[d]) discards[d]++;
      if (egr_take[d] && egr_valid[d] && link_clear == '0 && rst_n == '1) begin
        flight_t f;
        f.slots       = egr_slots[d];
        f.short_chunk = egr_short[d];
        f.due         = cycle + LATENCY;
        pipe[d].push_back(f);
        chunks_taken[d]++;
        for (int k = 0; k < 4; k++) begin
          if (k < int'(egr_count[d]) && !(egr_short[d] && k == 3)) monitor_slot(d, egr_slots[d][k]);
        end
      end
      for (int c = 0; c < 2; c++) begin
        avail[d][c] += int'(cred_ret[1-d][c]);
        if (avail[d][c] > pool[c])
          fail($sformatf(
               "die%0d class %0d: %0d credits above the pool of %0d", d, c, avail[d][c], pool[c]));
      end
    end
  endfunction

  function automatic void channel_drive();
    for (int d = 0; d < NUM_DIES; d++) begin
      int r;
      r            = 1 - d;
      egr_short[d] = (cycle % 4 == 3);
      egr_take[d]  = link_active && egr_valid[d] && chance(take_pct);
      ing_valid[r] = 1'b0;
      ing_tag[r]   = TAG_NONE;
      ing_short[r] = 1'b0;
      if (pipe[d].size() != 0 && pipe[d][0].due <= cycle) begin
        flight_t f;
        f            = pipe[d].pop_front();
        ing_valid[r] = 1'b1;
        ing_tag[r]   = TAG_AXI;
        ing_short[r] = f.short_chunk;
        ing_chunk[r] = f.slots;
        if (f.short_chunk) ing_chunk[r][3] = {$urandom, $urandom, $urandom, $urandom};
      end else if (chance(junk_pct)) begin
        ing_valid[r] = 1'b1;
        ing_tag[r]   = chance(50) ? TAG_MSG : TAG_STREAM;
        ing_short[r] = chance(25);
        for (int k = 0; k < 4; k++) ing_chunk[r][k] = {$urandom, $urandom, $urandom, $urandom};
      end
      for (int c = 0; c < 2; c++) begin
        cred_gnt[d][c] = 1'b0;
        if (link_active && cred_req_valid[d][c]
            && avail[d][c] >= int'(cred_req_slots[d][c]) && chance(
                gnt_pct
            )) begin
          cred_gnt[d][c] = 1'b1;
          avail[d][c] -= int'(cred_req_slots[d][c]);
        end
      end
    end
  endfunction

  function automatic void channel_clear();
    for (int d = 0; d < NUM_DIES; d++) begin
      pipe[d].delete();
      mon_rem[d]   = 0;
      mon_aw[d]    = 0;
      mon_wlast[d] = 0;
      for (int c = 0; c < 2; c++) avail[d][c] = pool[c];
    end
  endfunction

  // ==========================================================================
  // Agents
  // ==========================================================================

  axi_master master[NUM_DIES];
  axi_slave  slave [NUM_DIES];

  task automatic configure();
    int unsigned v;
    user_mask = 8'((1 << USER_W) - 1);
    void'($value$plusargs("empty_strb_pct=%d", empty_strb_pct));
    master[0] = new(sub_if0, 0);
    master[1] = new(sub_if1, 1);
    slave[0]  = new(mgr_if0, 0);
    slave[1]  = new(mgr_if1, 1);
    for (int d = 0; d < NUM_DIES; d++) begin
      master[d].remote = slave[1-d];
      if ($value$plusargs("bp=%d", v)) begin
        master[d].aw_pct = v;
        master[d].w_pct  = v;
        master[d].ar_pct = v;
        master[d].b_pct  = v;
        master[d].r_pct  = v;
        slave[d].aw_pct  = v;
        slave[d].w_pct   = v;
        slave[d].ar_pct  = v;
        slave[d].b_pct   = v;
        slave[d].r_pct   = v;
      end
      if ($value$plusargs("pause_w=%d", v)) master[d].pause_w = v;
      if ($value$plusargs("pause_r=%d", v)) slave[d].pause_r = v;
      if ($value$plusargs("s_w_pct=%d", v)) slave[d].w_pct = v;
      if ($value$plusargs("s_b_pct=%d", v)) slave[d].b_pct = v;
      if ($value$plusargs("s_r_pct=%d", v)) slave[d].r_pct = v;
      if ($value$plusargs("m_aw_pct=%d", v)) master[d].aw_pct = v;
      if ($value$plusargs("m_w_pct=%d", v)) master[d].w_pct = v;
      if ($value$plusargs("ids=%d", v)) master[d].id_range = v;
      if (master[d].id_range > (1 << ID_W)) master[d].id_range = 1 << ID_W;
      if ($value$plusargs("kind=%d", v)) master[d].kind = v;
      if ($value$plusargs("wr_pct=%d", v)) master[d].wr_pct = v;
      if ($value$plusargs("max_out=%d", v)) master[d].max_out = v;
      if ($test$plusargs("w_before_aw")) master[d].w_before_aw = 1'b1;
      if ($test$plusargs("one_write")) slave[d].one_write = 1'b1;
      if ($test$plusargs("no_interleave")) slave[d].interleave = 1'b0;
    end
    void'($value$plusargs("txns=%d", txns));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("up_delay=%d", up_delay));
    void'($value$plusargs("take_pct=%d", take_pct));
    void'($value$plusargs("gnt_pct=%d", gnt_pct));
    void'($value$plusargs("retrain_pm=%d", retrain_pm));
    void'($value$plusargs("down_pm=%d", down_pm));
    void'($value$plusargs("down_at=%d", down_at));
    void'($value$plusargs("junk_pct=%d", junk_pct));
    void'($value$plusargs("reset_pm=%d", reset_pm));
    void'($value$plusargs("min_rate_pm=%d", min_rate_pm));
    void'($value$plusargs("down_max=%d", down_max));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_die=%d", reset_die));
    void'($value$plusargs("first_lead=%d", first_lead));
    void'($value$plusargs("fabric_lead=%d", fabric_lead));
  endtask

  // Directed shapes: every burst type and size, and the longest narrow reads
  task automatic load_directed();
    if ($test$plusargs("directed")) begin
      for (int d = 0; d < NUM_DIES; d++) begin
        for (int wr = 0; wr < 2; wr++) begin
          for (int burst = 0; burst < 3; burst++) begin
            for (int size = 0; size < 7; size++) begin
              int lens[$];
              if (burst == 2) lens = '{1, 3, 7, 15};
              else if (burst == 0) lens = '{0, 1, 15};
              else lens = '{0, 1, 16, (4096 >> size) > 256 ? 255 : (4096 >> size) - 1};
              foreach (lens[i]) begin
                axi_txn t;
                t = make_txn(d, wr[0], 0, 4, 1);
                t.burst = 2'(burst);
                t.size = 3'(size);
                t.len = 8'(lens[i]);
                t.addr   = (t.addr & 64'hffff_ffff_ffff_f000)
                           + ((burst == 1) ? 64'd0 : 64'(($urandom_range(63)) << size));
                if (burst == 1 && size < 6) t.addr = t.addr + 64'(1 << size) - 1;
                if (burst == 1 && (((int'(t.addr) & 4095) + ((lens[i] + 1) << size)) > 4096))
                  t.addr = t.addr & 64'hffff_ffff_ffff_f000;
                if (wr) fill_write(t);
                master[d].dir_q.push_back(t);
              end
            end
          end
        end
      end
    end
    if ($test$plusargs("narrow256")) begin
      for (int d = 0; d < NUM_DIES; d++) begin
        for (int i = 0; i < 12; i++) begin
          axi_txn t;
          t       = make_txn(d, 1'b0, 0, 4, 1);
          t.burst = INCR;
          t.size  = 3'($urandom_range(4));
          t.len   = 8'd255;
          t.addr  = t.addr & 64'hffff_ffff_ffff_f000;
          master[d].dir_q.push_back(t);
          t = make_txn(d, chance(50), 0, 4, 0);
          master[d].dir_q.push_back(t);
        end
      end
    end
  endtask

  function automatic bit sub_valid(input int d);
    return (d == 0) ? (sub_if0.awvalid || sub_if0.wvalid || sub_if0.arvalid)
                    : (sub_if1.awvalid || sub_if1.wvalid || sub_if1.arvalid);
  endfunction

  // A fabric in reset keeps no protocol: every input of the die is random
  task automatic scramble_master(virtual hsd_axi_tb_if vif);
    vif.awvalid = chance(50);
    vif.awid    = 8'($urandom);
    vif.awaddr  = {$urandom, $urandom};
    vif.awlen   = 8'($urandom);
    vif.awsize  = 3'($urandom);
    vif.awburst = 2'($urandom);
    vif.wvalid  = chance(50);
    vif.wdata   = {16{$urandom}};
    vif.wstrb   = {$urandom, $urandom};
    vif.wlast   = chance(50);
    vif.bready  = chance(50);
    vif.arvalid = chance(50);
    vif.arid    = 8'($urandom);
    vif.araddr  = {$urandom, $urandom};
    vif.arlen   = 8'($urandom);
    vif.arsize  = 3'($urandom);
    vif.arburst = 2'($urandom);
    vif.rready  = chance(50);
  endtask

  task automatic scramble_slave(virtual hsd_axi_tb_if vif);
    vif.awready = chance(50);
    vif.wready  = chance(50);
    vif.arready = chance(50);
    vif.bvalid  = chance(50);
    vif.bid     = 8'($urandom);
    vif.bresp   = 2'($urandom);
    vif.rvalid  = chance(50);
    vif.rid     = 8'($urandom);
    vif.rdata   = {16{$urandom}};
    vif.rresp   = 2'($urandom);
    vif.rlast   = chance(50);
  endtask

  task automatic scramble(input int d);
    if (d == 0) begin
      scramble_master(sub_if0);
      scramble_slave(mgr_if0);
    end else begin
      scramble_master(sub_if1);
      scramble_slave(mgr_if1);
    end
  endtask

  // ==========================================================================
  // Link control
  // ==========================================================================

  int unsigned down_left;
  int unsigned retrain_left;

  // Negative edges until the reset is released
  function automatic int unsigned release_in();
    return (cycle < 16) ? 16 - int'(cycle) : reset_left;
  endfunction

  // A reset of one die is a link-down for the other
  function automatic void start_die_reset(input int unsigned d);
    rst_n[d]        = 1'b0;
    fabric_rst[d]   = 1'b0;
    link_clear[1-d] = 1'b1;
    link_up         = 1'b0;
    link_active     = 1'b0;
    reset_left      = $urandom_range(40, 16);
    down_left       = reset_left + $urandom_range(down_max, 50);
  endfunction

  // With fabric_lead set, the fabric of a die enters reset that many cycles
  // before the die itself, as the registered reset copies of the top level
  // make it.
  function automatic void link_drive();
    link_clear = '0;
    if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = '1;
    end
    if (cycle < 20) begin
      link_up     = 1'b0;
      link_active = 1'b0;
    end else if (lead_left != 0) begin
      lead_left--;
      if (lead_left == 0) start_die_reset(lead_die);
    end else if (down_left != 0) begin
      down_left--;
      if (down_left == 0) begin
        link_up     = 1'b1;
        link_active = 1'b1;
      end
    end else if (!link_up) begin
      if (cycle >= 20 + up_delay) begin
        link_up     = 1'b1;
        link_active = 1'b1;
      end
    end else if (retrain_left != 0) begin
      retrain_left--;
      if (retrain_left == 0) link_active = 1'b1;
    end else if ((reset_at != 0 && cycle == reset_at) || ($urandom_range(999999) < reset_pm)) begin
      int unsigned d;
      d = (reset_at != 0) ? reset_die : $urandom_range(1);
      if (fabric_lead != 0) begin
        lead_die      = d;
        lead_left     = fabric_lead;
        fabric_rst[d] = 1'b1;
      end else begin
        start_die_reset(d);
      end
    end else if ((down_at != 0 && cycle == down_at) || ($urandom_range(999999) < down_pm)) begin
      link_clear  = '1;
      link_up     = 1'b0;
      link_active = 1'b0;
      down_left   = $urandom_range(down_max, 50);
    end else if ($urandom_range(999999) < retrain_pm) begin
      link_active  = 1'b0;
      retrain_left = $urandom_range(300, 20);
    end
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================

  // Inputs change after the falling edge and handshakes are read at the rising
  // edge, so the testbench never races the design.
  initial begin
    bit                             draining;
    bit                             link_up_seen;
    bit                             link_active_seen;
    logic            [NUM_DIES-1:0] clear_seen;
    logic            [NUM_DIES-1:0] rst_seen;
    logic            [NUM_DIES-1:0] rst_prev;
    logic            [NUM_DIES-1:0] fabric_seen;
    longint unsigned                quiet;
    longint unsigned                start_cycle;
    configure();
    load_directed();

    // First requests meet the first cycle after reset
    for (int d = 0; d < NUM_DIES; d++) begin
      master[d].add(make_txn(d, 1'b1, master[d].serial++, master[d].id_range, master[d].kind));
      master[d].add(make_txn(d, 1'b0, master[d].serial++, master[d].id_range, master[d].kind));
      master[d].eager = 1'b1;
    end
    rst_n       = '0;
    fabric_rst  = '0;
    lead_left   = 0;
    link_up     = 1'b0;
    link_active = 1'b0;
    link_clear  = 1'b0;
    egr_take    = '0;
    egr_short   = '0;
    ing_valid   = '0;
    ing_short   = '0;
    cred_gnt    = '0;
    for (int d = 0; d < NUM_DIES; d++) begin
      master[d].reset_drive();
      slave[d].reset_drive();
      ing_tag[d]   = TAG_NONE;
      ing_chunk[d] = '0;
    end
    channel_clear();
    cycle    = 0;
    rst_prev = '0;
    draining = 1'b0;
    quiet    = 0;

    forever begin
      @(posedge clk);
      link_up_seen     = link_up;
      link_active_seen = link_active;
      clear_seen       = link_clear;
      rst_seen         = rst_n;
      fabric_seen      = fabric_rst;

      // No transfer in reset, nor at the first edge after it
      if (cycle > 1 && !rst_prev[0]) begin
        check(
            !sub_if0.awready && !sub_if0.wready && !sub_if0.arready && !sub_if0.bvalid
              && !sub_if0.rvalid && !mgr_if0.awvalid && !mgr_if0.wvalid && !mgr_if0.arvalid
              && !mgr_if0.bready && !mgr_if0.rready && cred_req_valid[0] == '0
              && cred_ret[0] == '0 && !egr_valid[0],
            "die0: a port is live during reset");
      end
      if (cycle > 1 && !rst_prev[1]) begin
        check(
            !sub_if1.awready && !sub_if1.wready && !sub_if1.arready && !sub_if1.bvalid
              && !sub_if1.rvalid && !mgr_if1.awvalid && !mgr_if1.wvalid && !mgr_if1.arvalid
              && !mgr_if1.bready && !mgr_if1.rready && cred_req_valid[1] == '0
              && cred_ret[1] == '0 && !egr_valid[1],
            "die1: a port is live during reset");
      end

      if (cycle >= 16) begin
        for (int d = 0; d < NUM_DIES; d++) begin
          master[d].now = cycle;
          if (rst_seen[d] && !fabric_seen[d]) begin
            master[d].sample(link_up_seen, link_up_seen && !link_active_seen);
            slave[d].sample(retrain_cycles >= 2);
          end
        end
        channel_sample();
      end
      for (int d = 0; d < NUM_DIES; d++) begin
        if (clear_seen[d]) begin
          downs++;
          master[d].link_down();
          slave[d].link_down();
          channel_clear();
        end
        if (!rst_seen[d] && rst_prev[d]) begin
          resets++;
          master[d].reset_all();
          slave[d].reset_all();
          channel_clear();
        end
      end
      rst_prev = rst_seen;
      if (link_up_seen && !link_active_seen) retrain_cycles++;
      else retrain_cycles = 0;

      if (cycle >= max_cycles) begin
        $fatal(1, "watchdog: %0d cycles, die0 %0d/%0d done, die1 %0d/%0d done", cycle,
               master[0].done_wr + master[0].done_rd, master[0].issued,
               master[1].done_wr + master[1].done_rd, master[1].issued);
      end

      if (master[0].issued >= txns && master[1].issued >= txns && master[0].idle()
          && master[1].idle() && slave[0].idle() && slave[1].idle()) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (quiet > 300) break;

      @(negedge clk);
      cycle++;
      if (cycle == 16) rst_n = '1;
      if (cycle >= 16) link_drive();

      // Requests presented up to first_lead cycles before the reset is
      // released must wait for the port enable
      for (int d = 0; d < NUM_DIES; d++) begin
        if (cycle >= 16 && rst_n[d] && !fabric_rst[d]) begin
          master[d].generate_some(txns);
          master[d].drive();
          slave[d].drive();
        end else if (fabric_rst[d]) begin
          scramble(d);
        end else if (release_in() <= first_lead) begin
          master[d].drive();
          slave[d].reset_drive();
          if (sub_valid(d)) early_shown[d]++;
        end else begin
          master[d].reset_drive();
          slave[d].reset_drive();
        end
      end
      if (cycle >= 16) channel_drive();
    end

    // Quiescence: every credit back, nothing left anywhere
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int c = 0; c < 2; c++) begin
        check(avail[d][c] == pool[c], $sformatf(
              "die%0d class %0d: %0d of %0d credits back", d, c, avail[d][c], pool[c]));
      end
      check(pipe[d].size() == 0, "channel not empty at the end");
      check(master[d].done_wr + master[d].done_rd + master[d].lost == master[d].issued, $sformatf(
            "die%0d: %0d of %0d transactions completed, %0d lost in resets",
            d,
            master[d].done_wr + master[d].done_rd,
            master[d].issued,
            master[d].lost
            ));
      $display(
          "die%0d: %0d writes, %0d reads, %0d SLVERR, %0d beats, %0d slots in %0d chunks, %0d discard events, %0d fill beats, %0d held beats without strobes",
          d, master[d].done_wr, master[d].done_rd, master[d].slverr_seen, master[d].data_beats,
          slots_sent[d], chunks_taken[d], discards[d], slave[d].fill_beats, slave[d].held_empty);
    end
    if ($test$plusargs("expect_held_empty"))
      check(slave[0].held_empty + slave[1].held_empty != 0,
            "no beat without strobes was held on W at a link-down");
    // Requests presented before the reset was released
    if (first_lead != 0) begin
      check(early_shown[0] + early_shown[1] != 0, "no request was presented in reset");
      $display("requests presented in reset: die0 %0d, die1 %0d cycles", early_shown[0],
               early_shown[1]);
    end

    // Discard events only follow a link-down
    for (int d = 0; d < NUM_DIES; d++) begin
      if (downs == 0 && resets == 0)
        check(discards[d] == 0, $sformatf(
              "die%0d: %0d discard events without a link-down", d, discards[d]));
    end

    // Data beats per cycle at each subordinate, reads and writes together
    for (int d = 0; d < NUM_DIES; d++) begin
      longint unsigned span;
      int unsigned     rate;
      span = master[d].last_beat - master[d].first_beat + 1;
      rate = int'((master[d].data_beats * 1000) / span);
      $display("die%0d: %0d data beats in %0d cycles, %0d per mille", d, master[d].data_beats,
               span, rate);
      if (min_rate_pm != 0)
        check(rate >= min_rate_pm, $sformatf(
              "die%0d: %0d beats per mille cycles, need %0d", d, rate, min_rate_pm));
    end
    $display("%0d cycles, %0d link-downs, %0d resets, %0d checks, %0d errors", cycle, downs,
             resets, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
