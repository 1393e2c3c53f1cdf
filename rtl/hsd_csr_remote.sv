// ============================================================================
// hsd_csr_remote.sv : access completion and remote register window
// ============================================================================

module hsd_csr_remote
  import hsd_pkg::*;
  import hsd_csr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Only the completion fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_req_t                     i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  data_t                        i_rdata,
    input  logic        [          15:0] i_sb_timeout,
    output logic                         o_pready,
    output logic        [APB_DATA_W-1:0] o_apb_prdata,
    output logic                         o_apb_pready,
    output logic                         o_apb_pslverr,
    output logic                         o_rreq_valid,
    output sb_payload_t                  o_rreq_payload,
    input  logic                         i_rreq_ready,
    input  logic                         i_rrsp_valid,
    input  sb_payload_t                  i_rrsp_payload,
    input  logic                         i_rreq_fail,
    output logic                         o_rind_rsp_valid,
    output sb_payload_t                  o_rind_rsp_payload
);

  // ==========================================================================
  // Port enable
  // ==========================================================================

  logic port_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r <= 1'b0;
    end else begin
      port_en_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Completion and remote window
  // ==========================================================================

  logic            pready_r;
  logic            win_wait_r;
  logic            rreq_valid_r;
  sb_rreq_t        rreq_r;
  // Reserved response bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  sb_rrsp_t        rrsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            win_start;
  logic            win_done;
  logic            win_refused;
  logic     [15:0] accept_wait_r;
  logic            pslverr_r;
  data_t           prdata_r;
  logic            rsp_valid_r;
  sb_rrsp_t        rsp_r;

  assign rrsp        = sb_rrsp_t'(i_rrsp_payload);
  assign win_start   = i_req.valid && !i_req.remote && i_req.window && (i_req.addr[1:0] == 2'b00);
  assign win_done    = win_wait_r && !rreq_valid_r && (i_rrsp_valid || i_rreq_fail);

  // A request the sideband does not take within its own timeout is dropped,
  // so APB cannot hang before the sideband handshake or without a partner.
  assign win_refused = rreq_valid_r && !i_rreq_ready && (accept_wait_r >= i_sb_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || win_start) accept_wait_r <= '0;
    else if (rreq_valid_r && (accept_wait_r != '1)) accept_wait_r <= accept_wait_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_wait_r   <= 1'b0;
      rreq_valid_r <= 1'b0;
      pready_r     <= 1'b0;
      pslverr_r    <= 1'b0;
      prdata_r     <= '0;
      rsp_valid_r  <= 1'b0;
      rsp_r        <= '0;
      rreq_r       <= '0;
    end else begin
      pready_r    <= 1'b0;
      rsp_valid_r <= 1'b0;

      // Local register file access
      if (i_req.valid && !i_req.remote && !i_req.window) begin
        pready_r  <= 1'b1;
        pslverr_r <= i_req.err;
        prdata_r  <= (i_req.err || i_req.write) ? '0 : i_rdata;
      end

      // Partner request
      if (i_req.valid && i_req.remote) begin
        rsp_valid_r <= 1'b1;
        rsp_r       <= '0;
        rsp_r.error <= i_req.err || i_req.window;
        rsp_r.rdata <= (i_req.err || i_req.window || i_req.write) ? '0 : i_rdata;
      end

      // Local access to the partner window; misaligned ones fail here
      if (i_req.valid && !i_req.remote && i_req.window && (i_req.addr[1:0] != 2'b00)) begin
        pready_r  <= 1'b1;
        pslverr_r <= 1'b1;
        prdata_r  <= '0;
      end
      if (win_start) begin
        win_wait_r   <= 1'b1;
        rreq_valid_r <= 1'b1;
        rreq_r       <= '0;
        rreq_r.write <= i_req.write;
        rreq_r.addr  <= {1'b0, i_req.addr};
        rreq_r.wdata <= i_req.write ? i_req.wdata : '0;
        rreq_r.strb  <= i_req.write ? i_req.strb : '0;
      end else if (rreq_valid_r && i_rreq_ready) begin
        rreq_valid_r <= 1'b0;
      end else if (win_refused) begin
        rreq_valid_r <= 1'b0;
        win_wait_r   <= 1'b0;
        pready_r     <= 1'b1;
        pslverr_r    <= 1'b1;
        prdata_r     <= '0;
      end
      if (win_done) begin
        win_wait_r <= 1'b0;
        pready_r   <= 1'b1;
        pslverr_r  <= i_rreq_fail || rrsp.error;
        prdata_r   <= (i_rreq_fail || rrsp.error || rreq_r.write) ? '0 : rrsp.rdata;
      end
    end
  end

  assign o_pready           = pready_r;
  assign o_apb_pready       = port_en_r && pready_r;
  assign o_apb_pslverr      = port_en_r && pready_r && pslverr_r;
  assign o_apb_prdata       = prdata_r;
  assign o_rreq_valid       = rreq_valid_r;
  assign o_rreq_payload     = sb_payload_t'(rreq_r);
  assign o_rind_rsp_valid   = rsp_valid_r;
  assign o_rind_rsp_payload = sb_payload_t'(rsp_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pready_enabled :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) pready_r |-> port_en_r)
  else $error("hsd_csr: PREADY raised before the port was enabled");
  a_rreq_hold :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    o_rreq_valid && !i_rreq_ready && !win_refused |=> o_rreq_valid && $stable(
      o_rreq_payload
  ))
  else $error("hsd_csr: remote request changed before ready");
  a_no_stray_rsp :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rrsp_valid |-> win_wait_r)
  else $error("hsd_csr: remote response without a request");
`endif

endmodule
