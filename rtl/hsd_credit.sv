// ============================================================================
// hsd_credit.sv : per-class slot credits and credit field
// ============================================================================

module hsd_credit
  import hsd_pkg::*;
#(
    parameter  type         cnt_t   = cred_cnt_t,
    parameter  type         field_t = cred_field_t,
    localparam int unsigned CNT_W   = $bits(cnt_t)
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_link_clear,
    input  logic                                     i_pool_load,
    input  cnt_t   [NUM_CLASSES-1:0]                 i_partner_pool,
    input  logic   [NUM_CLASSES-1:0]                 i_req_valid,
    input  logic   [NUM_CLASSES-1:0][CRED_REQ_W-1:0] i_req_slots,
    output logic   [NUM_CLASSES-1:0]                 o_gnt,
    input  logic   [NUM_CLASSES-1:0][CRED_RET_W-1:0] i_ret,
    output field_t                                   o_tx_field,
    input  logic                                     i_tx_field_taken,
    input  logic                                     i_rx_field_valid,
    input  field_t                                   i_rx_field,
    output cnt_t   [NUM_CLASSES-1:0]                 o_avail,
    output logic                                     o_owed
);

  localparam int unsigned CLS_W = 3;
  localparam int unsigned CLS_NUM = 2 ** CLS_W;

  typedef logic [CLS_W-1:0] cls_t;
  typedef cnt_t [NUM_CLASSES-1:0] cnt_vec_t;
  typedef cnt_t [CLS_NUM-1:0] cnt_pad_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  // Transmit credits
  cnt_vec_t                   pool_r;
  cnt_vec_t                   avail_r;
  cnt_vec_t                   add_r;
  logic     [NUM_CLASSES-1:0] gnt;

  // Pool load, applied through the add stage
  logic                       load_r;
  cnt_vec_t                   load_delta_r;

  // Received fields: stage 1 holds the field, stage 2 the differences
  logic                       rxf_valid_r;
  field_t                     rxf_r;
  cnt_vec_t                   seen_r;
  cnt_pad_t                   seen_pad;
  cls_t                       rx_pend_cls;
  cls_t                       rx_rot_cls;
  cnt_t                       rx_pend_diff;
  cnt_t                       rx_rot_diff;
  cls_t                       d_pend_cls_r;
  cls_t                       d_rot_cls_r;
  cnt_t                       d_pend_diff_r;
  cnt_t                       d_rot_diff_r;

  // Returns and the field to send
  cnt_vec_t                   ret_cnt_r;
  cnt_pad_t                   ret_cnt_pad;
  cnt_vec_t                   reported_r;
  logic     [NUM_CLASSES-1:0] unreported;
  logic     [    CLS_NUM-1:0] unreported_pad;
  cls_t                       pend_ptr_r;
  cls_t                       rot_ptr_r;
  cls_t                       pend_pick;
  logic                       pend_found;
  field_t                     field_nxt;
  field_t                     field_r;

  function automatic cls_t cls_wrap(input cls_t cls, input logic [CLS_W:0] step);
    logic [CLS_W:0] sum;
    sum = {1'b0, cls} + step;
    if (sum >= (CLS_W + 1)'(NUM_CLASSES)) sum = sum - (CLS_W + 1)'(NUM_CLASSES);
    return sum[CLS_W-1:0];
  endfunction

  function automatic logic cls_valid(input cls_t cls);
    return cls < cls_t'(NUM_CLASSES);
  endfunction

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  // A grant compares against the registered count only, so credits arriving
  // in the same cycle wait for the next one.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      gnt[c] = i_req_valid[c] && (avail_r[c] >= CNT_W'(i_req_slots[c]));
    end
  end

  assign o_gnt = gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      avail_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        avail_r[c] <= avail_r[c] + add_r[c] - (gnt[c] ? CNT_W'(i_req_slots[c]) : '0);
      end
    end
  end

  assign o_avail = avail_r;

  // --------------------------------------------------------------------------
  // Pool
  // --------------------------------------------------------------------------
  // A load after a retrain keeps the credits in use and applies only the
  // change of the pool.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      pool_r       <= '0;
      load_r       <= 1'b0;
      load_delta_r <= '0;
    end else begin
      load_r <= i_pool_load;
      if (i_pool_load) begin
        pool_r <= i_partner_pool;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          load_delta_r[c] <= i_partner_pool[c] - pool_r[c];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Received credit fields
  // --------------------------------------------------------------------------
  // Both entries come from one snapshot of the sender, so when they name
  // the same class the pending entry adds nothing and is dropped.
  assign rx_pend_cls = (rxf_valid_r && cls_valid(
      rxf_r.pending.cls
  ) && (rxf_r.pending.cls != rxf_r.rotate.cls)) ? rxf_r.pending.cls : CLS_EMPTY;
  assign rx_rot_cls = (rxf_valid_r && cls_valid(rxf_r.rotate.cls)) ? rxf_r.rotate.cls : CLS_EMPTY;

  // Class indices are three bits wide, so every indexed read goes through a
  // copy padded to eight classes whose last entry reads as zero.
  assign seen_pad = {cnt_t'(0), seen_r};
  assign rx_pend_diff = rxf_r.pending.count - seen_pad[rxf_r.pending.cls];
  assign rx_rot_diff = rxf_r.rotate.count - seen_pad[rxf_r.rotate.cls];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      rxf_valid_r   <= 1'b0;
      rxf_r         <= '0;
      seen_r        <= '0;
      d_pend_cls_r  <= CLS_EMPTY;
      d_rot_cls_r   <= CLS_EMPTY;
      d_pend_diff_r <= '0;
      d_rot_diff_r  <= '0;
      add_r         <= '0;
    end else begin
      rxf_valid_r <= i_rx_field_valid;
      if (i_rx_field_valid) rxf_r <= i_rx_field;

      d_pend_cls_r  <= rx_pend_cls;
      d_rot_cls_r   <= rx_rot_cls;
      d_pend_diff_r <= rx_pend_diff;
      d_rot_diff_r  <= rx_rot_diff;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (rx_pend_cls == cls_t'(c)) seen_r[c] <= rxf_r.pending.count;
        if (rx_rot_cls == cls_t'(c)) seen_r[c] <= rxf_r.rotate.count;
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        add_r[c] <= (d_pend_cls_r == cls_t'(c) ? d_pend_diff_r : '0) +
                    (d_rot_cls_r == cls_t'(c) ? d_rot_diff_r : '0) +
                    (load_r ? load_delta_r[c] : '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Returns
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      ret_cnt_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ret_cnt_r[c] <= ret_cnt_r[c] + CNT_W'(i_ret[c]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit field
  // --------------------------------------------------------------------------
  // The pending entry skips the class that the rotate entry carries anyway.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      unreported[c] = (ret_cnt_r[c] != reported_r[c]) && (cls_t'(c) != rot_ptr_r);
    end
  end

  assign unreported_pad = {(CLS_NUM - NUM_CLASSES)'(0), unreported};
  assign ret_cnt_pad    = {cnt_t'(0), ret_cnt_r};

  always_comb begin
    pend_pick  = CLS_EMPTY;
    pend_found = 1'b0;
    for (int step = 1; step <= NUM_CLASSES; step++) begin
      if (!pend_found && unreported_pad[cls_wrap(pend_ptr_r, (CLS_W+1)'(step))]) begin
        pend_pick  = cls_wrap(pend_ptr_r, (CLS_W + 1)'(step));
        pend_found = 1'b1;
      end
    end
  end

  always_comb begin
    field_nxt.rotate.cls    = rot_ptr_r;
    field_nxt.rotate.count  = ret_cnt_pad[rot_ptr_r];
    field_nxt.pending.cls   = pend_pick;
    field_nxt.pending.count = pend_found ? ret_cnt_pad[pend_pick] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      field_r    <= '{rotate: '{cls: CLS_EMPTY, count: '0}, pending: '{cls: CLS_EMPTY, count: '0}};
      reported_r <= '0;
      pend_ptr_r <= cls_t'(NUM_CLASSES - 1);
      rot_ptr_r  <= '0;
    end else begin
      field_r <= field_nxt;
      if (i_tx_field_taken) begin
        if (cls_valid(field_r.pending.cls)) pend_ptr_r <= field_r.pending.cls;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (field_r.pending.cls == cls_t'(c)) reported_r[c] <= field_r.pending.count;
          if (field_r.rotate.cls == cls_t'(c)) reported_r[c] <= field_r.rotate.count;
        end
        rot_ptr_r <= cls_wrap(rot_ptr_r, (CLS_W + 1)'(1));
      end
    end
  end

  assign o_tx_field = field_r;

  // Returns counted and not yet carried by a taken field, in any class
  logic [NUM_CLASSES-1:0] owed;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) owed[c] = ret_cnt_r[c] != reported_r[c];
  end

  assign o_owed = owed != '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Credits granted and credits returned by the partner, as applied to the
  // available count
  int unsigned granted_sum_r [NUM_CLASSES];
  int unsigned returned_sum_r[NUM_CLASSES];
  cnt_t        ret_add_r     [NUM_CLASSES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_clear) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        granted_sum_r[c]  <= 0;
        returned_sum_r[c] <= 0;
        ret_add_r[c]      <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ret_add_r[c] <= (d_pend_cls_r == cls_t'(c) ? d_pend_diff_r : '0) +
                        (d_rot_cls_r == cls_t'(c) ? d_rot_diff_r : '0);
        returned_sum_r[c] <= returned_sum_r[c] + int'(ret_add_r[c]);
        if (gnt[c]) granted_sum_r[c] <= granted_sum_r[c] + int'(i_req_slots[c]);
      end
    end
  end

  // Both credit checks wait until a pool load has reached the count
  logic load_d_r;
  logic settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) load_d_r <= 1'b0;
    else load_d_r <= load_r;
  end

  assign settled = !load_r && !load_d_r;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_assert
    logic                  conserved;
    logic                  req_wait_r;
    logic [CRED_REQ_W-1:0] slots_d_r;

    // Request left waiting in the previous cycle
    always_ff @(posedge i_clk) begin
      req_wait_r <= i_rst_n && !i_link_clear && i_req_valid[c] && !gnt[c];
      slots_d_r  <= i_req_slots[c];
    end

    assign conserved = (returned_sum_r[c] <= granted_sum_r[c]) &&
                       (int'(avail_r[c]) + granted_sum_r[c] - returned_sum_r[c] == int'(pool_r[c]));

    a_avail_le_pool :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
      settled |-> avail_r[c] <= pool_r[c])
    else $error("hsd_credit: class %0d holds more credits than its pool", c);

    a_conserved :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear) settled |-> conserved)
    else $error("hsd_credit: class %0d credits not conserved", c);

    a_req_nonzero :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
      i_req_valid[c] |-> i_req_slots[c] != '0)
    else $error("hsd_credit: class %0d requests zero slots", c);

    a_gnt_held :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1 || i_link_clear)
      req_wait_r |-> i_req_valid[c] && (i_req_slots[c] == slots_d_r))
    else $error("hsd_credit: class %0d request dropped before its grant", c);
  end
`endif

endmodule
