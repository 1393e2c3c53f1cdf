// ============================================================================
// hsd_axi_sub_rd.sv : subordinate read channels and read-data buffer
// ============================================================================

module hsd_axi_sub_rd
  import hsd_pkg::*;
  import hsd_axi_pkg::*;
#(
    parameter  int unsigned AXI_ID_W    = 8,
    parameter  int unsigned AXI_ADDR_W  = 64,
    parameter  int unsigned AXI_USER_W  = 0,
    localparam int unsigned AXI_USER_PW = (AXI_USER_W > 0) ? AXI_USER_W : 1,
    localparam int unsigned NUM_IDS     = 1 << AXI_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,
    input logic i_link_active,
    input logic i_link_clear,

    // AXI4 subordinate read channels
    input  logic  [   AXI_ID_W-1:0] i_arid,
    input  logic  [ AXI_ADDR_W-1:0] i_araddr,
    input  logic  [            7:0] i_arlen,
    input  logic  [            2:0] i_arsize,
    input  logic  [            1:0] i_arburst,
    input  logic                    i_arlock,
    input  logic  [            3:0] i_arcache,
    input  logic  [            2:0] i_arprot,
    input  logic  [            3:0] i_arqos,
    input  logic  [            3:0] i_arregion,
    input  logic  [AXI_USER_PW-1:0] i_aruser,
    input  logic                    i_arvalid,
    output logic                    o_arready,
    output logic  [   AXI_ID_W-1:0] o_rid,
    output data_t                   o_rdata,
    output logic  [            1:0] o_rresp,
    output logic                    o_rlast,
    output logic                    o_rvalid,
    input  logic                    i_rready,

    // AR packets to the egress
    output logic     o_ar_valid,
    output axi_req_t o_ar_req,
    input  logic     i_ar_pop,

    // Read data from the parser
    input logic    i_r_valid,
    input data_t   i_r_data,
    input r_side_t i_r_side,

    // Reads cut by a link-down
    output logic o_evt
);

  localparam int unsigned RING_W = $clog2(MAX_READS);
  localparam int unsigned CNT_W = $clog2(MAX_READS + 1);
  localparam int unsigned RSV_W = $clog2(RDB_BEATS + 1);

  typedef logic [RING_W-1:0] ring_ptr_t;
  typedef logic [CNT_W-1:0] ring_cnt_t;
  typedef logic [RSV_W-1:0] rsv_t;

  // ==========================================================================
  // Link state
  // ==========================================================================

  logic link_down;
  logic link_ok;

  assign link_down = !i_link_up;
  assign link_ok   = i_link_up && i_link_active;

  // ==========================================================================
  // Port enable
  // ==========================================================================

  // Every ready output is qualified by this register, so no output is a
  // function of the reset input.
  logic port_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) port_en_r <= 1'b0;
    else port_en_r <= 1'b1;
  end

  // ==========================================================================
  // Read ring
  // ==========================================================================

  // Every accepted read holds one entry in acceptance order until its RLAST
  // has been delivered. Failed entries are answered from the ring head with
  // SLVERR beats, and no read is accepted on a live link while any remain,
  // so they always form the oldest part of the ring.
  logic      [ AXI_ID_W-1:0] ring_id_r       [MAX_READS];
  logic      [          7:0] ring_len_r      [MAX_READS];
  logic      [MAX_READS-1:0] ring_fail_r;
  logic      [MAX_READS-1:0] ring_refused_r;
  ring_ptr_t                 ring_head_r;
  ring_ptr_t                 ring_tail_r;
  ring_cnt_t                 ring_count_r;
  ring_cnt_t                 fail_count_r;
  rsv_t                      rsv_r;

  // Per ID: reads delivered but not yet retired, beats of the current burst
  logic      [    CNT_W-1:0] done_count_r    [  NUM_IDS];
  logic      [  NUM_IDS-1:0] done_nonzero_r;
  logic      [          7:0] beat_count_r    [  NUM_IDS];

  logic                      ar_fifo_full;
  logic                      ar_fifo_empty;
  logic                      ar_hs;
  logic                      stage_valid_r;
  logic                      stage_fail_r;
  logic                      stage_refused_r;
  axi_req_t                  stage_req_r;
  axi_req_t                  ar_req;
  logic                      stage_move;
  logic                      room;
  logic      [      RSV_W:0] rsv_need;
  logic      [ AXI_ID_W-1:0] head_id_r;
  logic      [          7:0] head_len_r;
  logic                      head_fail;
  logic                      retire;
  logic                      gen_ready;

  // A request enters a one-entry stage, so ARREADY depends on registered
  // state only. Its fate is fixed by the link state at the handshake and
  // turns to failure on a link-down, and it moves into the ring once the
  // reservation rules allow.
  assign rsv_need = {1'b0, rsv_r} + (RSV_W + 1)'(stage_req_r.len) + 1'b1;
  assign room = (rsv_need <= (RSV_W + 1)'(RDB_BEATS));

  assign stage_move = stage_valid_r && !i_link_clear && (ring_count_r < ring_cnt_t'(MAX_READS))
                      && (stage_fail_r
                          || (link_ok && !ar_fifo_full && room && (fail_count_r == '0)));

  assign o_arready = port_en_r && !i_link_clear && (link_down || link_ok)
                     && (!stage_valid_r || stage_move);
  assign ar_hs = i_arvalid && o_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r   <= 1'b0;
      stage_fail_r    <= 1'b0;
      stage_refused_r <= 1'b0;
    end else begin
      if (ar_hs) begin
        stage_valid_r   <= 1'b1;
        stage_fail_r    <= link_down;
        stage_refused_r <= link_down;
      end else if (stage_move) begin
        stage_valid_r <= 1'b0;
      end else if (i_link_clear) begin
        stage_fail_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_hs) stage_req_r <= ar_req;
  end

  assign head_fail = ring_fail_r[ring_head_r];
  assign retire    = (ring_count_r != '0) && done_nonzero_r[head_id_r];
  assign gen_ready = (ring_count_r != '0) && head_fail && !done_nonzero_r[head_id_r];

  always_ff @(posedge i_clk) begin
    if (stage_move) begin
      ring_id_r[ring_tail_r]  <= stage_req_r.id[AXI_ID_W-1:0];
      ring_len_r[ring_tail_r] <= stage_req_r.len;
    end
  end

  // The ID and length of the head entry are held in registers, so the
  // per-ID lookups start from a register rather than from the ring mux. A
  // request written at the new head position in the same cycle bypasses the
  // ring.
  ring_ptr_t head_plus_one;

  assign head_plus_one = ring_head_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (retire) begin
      if (stage_move && (ring_tail_r == head_plus_one)) begin
        head_id_r  <= stage_req_r.id[AXI_ID_W-1:0];
        head_len_r <= stage_req_r.len;
      end else begin
        head_id_r  <= ring_id_r[head_plus_one];
        head_len_r <= ring_len_r[head_plus_one];
      end
    end else if (stage_move && (ring_tail_r == ring_head_r)) begin
      head_id_r  <= stage_req_r.id[AXI_ID_W-1:0];
      head_len_r <= stage_req_r.len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_fail_r    <= '0;
      ring_refused_r <= '0;
      ring_head_r    <= '0;
      ring_tail_r    <= '0;
      ring_count_r   <= '0;
      fail_count_r   <= '0;
    end else begin
      if (i_link_clear) begin
        ring_fail_r  <= '1;
        fail_count_r <= ring_count_r - ring_cnt_t'(retire);
      end else begin
        if (stage_move) ring_fail_r[ring_tail_r] <= stage_fail_r;
        fail_count_r <= fail_count_r + ring_cnt_t'(stage_move && stage_fail_r)
                        - ring_cnt_t'(retire && head_fail);
      end
      if (stage_move) ring_refused_r[ring_tail_r] <= stage_refused_r;
      if (stage_move) ring_tail_r <= ring_tail_r + 1'b1;
      if (retire) ring_head_r <= ring_head_r + 1'b1;
      ring_count_r <= ring_count_r + ring_cnt_t'(stage_move) - ring_cnt_t'(retire);
    end
  end

  // ==========================================================================
  // AR packets
  // ==========================================================================

  always_comb begin
    ar_req        = '0;
    ar_req.id     = id_t'(i_arid);
    ar_req.addr   = ADDR_MAX_W'(i_araddr);
    ar_req.len    = i_arlen;
    ar_req.size   = i_arsize;
    ar_req.burst  = i_arburst;
    ar_req.lock   = i_arlock;
    ar_req.cache  = i_arcache;
    ar_req.prot   = i_arprot;
    ar_req.qos    = i_arqos;
    ar_req.region = i_arregion;
    if (AXI_USER_W > 0) ar_req.user = USER_MAX_W'(i_aruser);
  end

  hsd_fifo #(
      .DEPTH(4),
      .WIDTH($bits(axi_req_t))
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_link_clear),
      .i_push (stage_move && !stage_fail_r),
      .i_data (stage_req_r),
      .o_full (ar_fifo_full),
      .i_pop  (i_ar_pop),
      .o_data (o_ar_req),
      .o_empty(ar_fifo_empty),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_ar_valid = !ar_fifo_empty;

  // ==========================================================================
  // Read-data buffer
  // ==========================================================================

  logic    rdb_valid;
  data_t   rdb_data;
  r_side_t rdb_side;
  logic    rdb_pop;

  hsd_axi_ramq #(
      .DEPTH (RDB_BEATS),
      .DATA_W(DATA_W),
      .SIDE_W($bits(r_side_t))
  ) u_rdb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_link_clear),
      .i_push     (i_r_valid && !i_link_clear),
      .i_push_data(i_r_data),
      .i_push_side(i_r_side),
      // Occupancy is bounded by the admission rules
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_pop      (rdb_pop),
      .o_valid    (rdb_valid),
      .o_data     (rdb_data),
      .o_side     (rdb_side)
  );

  // ==========================================================================
  // R output
  // ==========================================================================

  // The output register survives a link-down because RVALID must hold
  logic                 rvalid_r;
  logic  [AXI_ID_W-1:0] rid_r;
  data_t                rdata_r;
  logic  [         1:0] rresp_r;
  logic                 rlast_r;
  logic                 load;
  logic                 gen_load;
  logic                 load_any;
  logic  [AXI_ID_W-1:0] load_id;
  logic                 load_last;

  // The ID and RLAST of the next beat come from registers alone, so RREADY
  // only gates the per-ID updates.
  assign load      = !rvalid_r || i_rready;
  assign rdb_pop   = load && rdb_valid && !i_link_clear;
  assign gen_load  = load && !rdb_valid && gen_ready && !i_link_clear;
  assign load_any  = rdb_pop || gen_load;
  assign load_id   = rdb_valid ? rdb_side.id[AXI_ID_W-1:0] : head_id_r;
  assign load_last = rdb_valid ? rdb_side.last : (beat_count_r[head_id_r] == head_len_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
    end else if (rdb_pop || gen_load) begin
      rvalid_r <= 1'b1;
    end else if (i_rready) begin
      rvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rdb_pop) begin
      rid_r   <= load_id;
      rdata_r <= rdb_data;
      rresp_r <= rdb_side.resp;
      rlast_r <= load_last;
    end else if (gen_load) begin
      rid_r   <= load_id;
      rdata_r <= '0;
      rresp_r <= RESP_SLVERR;
      rlast_r <= load_last;
    end
  end

  assign o_rvalid = rvalid_r;
  assign o_rid    = rid_r;
  assign o_rdata  = rdata_r;
  assign o_rresp  = rresp_r;
  assign o_rlast  = rlast_r;

  // ==========================================================================
  // Per-ID counts and reservation
  // ==========================================================================

  logic [NUM_IDS-1:0] load_sel;
  logic [NUM_IDS-1:0] head_sel;

  always_comb begin
    for (int x = 0; x < NUM_IDS; x++) begin
      load_sel[x] = (load_id == AXI_ID_W'(x));
      head_sel[x] = (head_id_r == AXI_ID_W'(x));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int x = 0; x < NUM_IDS; x++) begin
        done_count_r[x] <= '0;
        beat_count_r[x] <= '0;
      end
      done_nonzero_r <= '0;
    end else begin
      for (int x = 0; x < NUM_IDS; x++) begin
        logic             hit;
        logic [CNT_W-1:0] count_nxt;
        hit = load_any && load_sel[x];
        if (hit) beat_count_r[x] <= load_last ? 8'd0 : beat_count_r[x] + 1'b1;
        count_nxt = done_count_r[x] + CNT_W'(hit && load_last) - CNT_W'(retire && head_sel[x]);
        done_count_r[x]   <= count_nxt;
        done_nonzero_r[x] <= (count_nxt != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      rsv_r <= '0;
    end else begin
      rsv_r <= rsv_r + (stage_move && !stage_fail_r ? RSV_W'(stage_req_r.len) + 1'b1 : '0)
               - RSV_W'(rdb_pop);
    end
  end

  assign o_evt = gen_load && load_last && !ring_refused_r[ring_head_r];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A master in reset drops ARVALID up to two edges before the unit reset
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_arvalid && !o_arready ##1 !i_arvalid |-> ##[1:2] !i_rst_n)
  else $error("hsd_axi_sub_rd: ARVALID dropped before ARREADY");
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rid
  ) && $stable(
      o_rlast
  ) && $stable(
      o_rresp
  ))
  else $error("hsd_axi_sub_rd: R changed before RREADY");
  a_rsv_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) int'(rsv_r) <= RDB_BEATS)
  else $error("hsd_axi_sub_rd: reservation above the buffer size");
  a_rdb_reserved :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    i_r_valid && !i_link_clear |-> rsv_r != '0)
  else $error("hsd_axi_sub_rd: read data without a reservation");
  a_head_copy :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    ring_count_r != '0
      |-> head_id_r == ring_id_r[ring_head_r] && head_len_r == ring_len_r[ring_head_r])
  else $error("hsd_axi_sub_rd: head copy differs from the ring");
  a_nonzero_copy :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    ring_count_r != '0 |-> done_nonzero_r[head_id_r] == (done_count_r[head_id_r] != '0))
  else $error("hsd_axi_sub_rd: nonzero flag differs from its count");
  a_fail_prefix :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) fail_count_r <= ring_count_r)
  else $error("hsd_axi_sub_rd: failed count above ring count");
  a_no_mix :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    rdb_valid |-> !(head_fail && ring_count_r != '0 && done_count_r[head_id_r] == '0
                    && fail_count_r != '0 && !i_link_up))
  else $error("hsd_axi_sub_rd: buffered data while failed reads are pending");
`endif

endmodule
