// ============================================================================
// hsd_csr_access.sv : APB capture, request order and decode
// ============================================================================

module hsd_csr_access
  import hsd_pkg::*;
  import hsd_csr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_apb_psel,
    input  logic                         i_apb_pwrite,
    input  logic        [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic        [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic        [           3:0] i_apb_pstrb,
    input  logic                         i_pready,
    input  logic                         i_rind_valid,
    input  sb_payload_t                  i_rind_payload,
    output csr_req_t                     o_req
);

  // ==========================================================================
  // APB capture
  // ==========================================================================

  // The APB request is registered before it is decoded, so the decode starts
  // from a register instead of an input that arrives late in the cycle. This
  // costs a local access its second wait state.
  logic        loc_busy_r;
  logic        apb_valid_r;
  logic        apb_write_r;
  addr_t       apb_addr_r;
  data_t       apb_wdata_r;
  logic  [3:0] apb_strb_r;
  logic        apb_take;

  assign apb_take = i_apb_psel && !loc_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loc_busy_r <= 1'b0;
    end else if (apb_take) begin
      loc_busy_r <= 1'b1;
    end else if (i_pready) begin
      loc_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (apb_take) begin
      apb_write_r <= i_apb_pwrite;
      apb_addr_r  <= i_apb_paddr;
      apb_wdata_r <= i_apb_pwdata;
      apb_strb_r  <= i_apb_pstrb;
    end
  end

  // ==========================================================================
  // Request selection
  // ==========================================================================

  // Requests are served in arrival order. A captured local access and a
  // remote request in the same cycle go local first, and the remote one waits
  // in rem_pend_r for at most one cycle.
  logic     rem_pend_r;
  sb_rreq_t rem_hold_r;
  sb_rreq_t rind;
  // Reserved request bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  sb_rreq_t rem_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     take_loc;
  logic     take_rem;

  assign rind     = sb_rreq_t'(i_rind_payload);
  assign take_rem = rem_pend_r || (i_rind_valid && !apb_valid_r);
  assign take_loc = apb_valid_r && !rem_pend_r;
  assign rem_req  = rem_pend_r ? rem_hold_r : rind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_valid_r <= 1'b0;
      rem_pend_r  <= 1'b0;
    end else begin
      apb_valid_r <= apb_take || (apb_valid_r && !take_loc);
      rem_pend_r  <= i_rind_valid && take_loc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rind_valid) rem_hold_r <= rind;
  end

  // ==========================================================================
  // Decode stage
  // ==========================================================================

  logic                     d_valid_r;
  logic                     d_remote_r;
  logic                     d_window_r;
  logic                     d_write_r;
  data_t                    d_wdata_r;
  logic    [           3:0] d_strb_r;
  logic    [WINDOW_BIT-1:0] d_addr_r;
  reg_e                     d_kind_r;
  index_t                   d_index_r;
  logic                     d_err_r;

  addr_t                    sel_addr;
  logic                     sel_write;
  decode_t                  sel_dec;
  logic                     sel_window;

  always_comb begin
    sel_addr   = take_rem ? rem_req.addr : apb_addr_r;
    sel_write  = take_rem ? rem_req.write : apb_write_r;
    sel_window = sel_addr[WINDOW_BIT];
    sel_dec    = decode(sel_addr);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r  <= 1'b0;
      d_remote_r <= 1'b0;
    end else begin
      d_valid_r  <= take_rem || take_loc;
      d_remote_r <= take_rem;
    end
  end

  always_ff @(posedge i_clk) begin
    d_window_r <= sel_window;
    d_write_r  <= sel_write;
    d_wdata_r  <= take_rem ? rem_req.wdata : apb_wdata_r;
    d_strb_r   <= take_rem ? rem_req.strb : apb_strb_r;
    d_addr_r   <= sel_addr[WINDOW_BIT-1:0];
    d_kind_r   <= sel_dec.kind;
    d_index_r  <= sel_dec.index;
    // Partner requests into the partner window are refused, not forwarded
    d_err_r    <= (sel_dec.kind == R_NONE) || (sel_write && !sel_dec.writable);
  end

  // ==========================================================================
  // Execute
  // ==========================================================================

  logic e_local;

  // Local window accesses go to the sideband instead of the register file
  assign e_local = d_valid_r && !(d_window_r && !d_remote_r);

  always_comb begin
    o_req            = '0;
    o_req.valid      = d_valid_r;
    o_req.remote     = d_remote_r;
    o_req.window     = d_window_r;
    o_req.write      = d_write_r;
    o_req.wdata      = d_wdata_r;
    o_req.strb       = d_strb_r;
    o_req.addr       = d_addr_r;
    o_req.kind       = d_kind_r;
    o_req.index      = d_index_r;
    o_req.err        = d_err_r;
    o_req.exec       = e_local && !(d_window_r || d_err_r);
    o_req.exec_read  = o_req.exec && !d_write_r;
    o_req.exec_write = o_req.exec && d_write_r;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_local :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) apb_take |-> !apb_valid_r)
  else $error("hsd_csr: second local access taken");
  a_rem_not_lost :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rind_valid |-> !rem_pend_r)
  else $error("hsd_csr: partner request while one is waiting");
`endif

endmodule
