// ============================================================================
// hsd_msg.sv : message interface and stream channel
// ============================================================================

module hsd_msg
  import hsd_pkg::*;
  import hsd_msg_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_msg_tx_valid,
    input  logic       [  1:0]                 i_msg_tx_class,
    input  logic       [511:0]                 i_msg_tx_data,
    output logic       [  3:0]                 o_msg_tx_credit,
    output logic                               o_msg_rx_valid,
    output logic       [  1:0]                 o_msg_rx_class,
    output logic       [511:0]                 o_msg_rx_data,
    input  logic       [  3:0]                 i_msg_rx_credit,
    input  logic                               i_st_tx_tvalid,
    output logic                               o_st_tx_tready,
    input  logic       [511:0]                 i_st_tx_tdata,
    input  logic       [ 63:0]                 i_st_tx_tkeep,
    input  logic                               i_st_tx_tlast,
    output logic                               o_st_rx_tvalid,
    input  logic                               i_st_rx_tready,
    output logic       [511:0]                 o_st_rx_tdata,
    output logic       [ 63:0]                 o_st_rx_tkeep,
    output logic                               o_st_rx_tlast,
    input  logic                               i_link_up,
    input  logic                               i_link_active,
    input  logic                               i_link_clear,
    output logic       [  1:0]                 o_egr_valid,
    output logic       [  1:0]                 o_egr_more,
    output logic       [  1:0][           2:0] o_egr_count,
    output chunk_t     [  1:0]                 o_egr_slots,
    input  logic       [  1:0]                 i_egr_take,
    input  logic                               i_egr_short,
    input  logic                               i_ing_valid,
    input  chunk_tag_e                         i_ing_tag,
    input  logic                               i_ing_short,
    input  chunk_t                             i_ing_chunk,
    output logic       [  4:0]                 o_cred_req_valid,
    output logic       [  4:0][CRED_REQ_W-1:0] o_cred_req_slots,
    input  logic       [  4:0]                 i_cred_gnt,
    output logic       [  4:0][CRED_RET_W-1:0] o_cred_ret,
    output logic                               o_evt_msg_discard,
    output logic                               o_evt_stream_discard
);

  localparam int unsigned EGR_MSG = 0;
  localparam int unsigned EGR_STREAM = 1;
  localparam int unsigned CRED_STREAM = NUM_MSG_CLASSES;
  localparam int unsigned EGR_DEPTH = 32;
  localparam int unsigned MSG_IQ = 8;
  localparam int unsigned ST_BUF = 32;
  localparam int unsigned DISC_W = 10;

  // ==========================================================================
  // Port enable
  // ==========================================================================

  // Qualifies TREADY and the credit pulses, so that no ready or credit output
  // follows the reset input within a cycle
  logic port_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r <= 1'b0;
    end else begin
      port_en_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Message transmit
  // ==========================================================================

  logic         mtx_wr_valid;
  logic   [2:0] mtx_wr_count;
  chunk_t       mtx_wr_slots;
  logic   [3:0] mtx_wr_end;
  logic         mtx_wr_ready;
  logic   [5:0] mtx_discard;

  hsd_msg_tx #(
      .IQ_DEPTH(MSG_IQ)
  ) u_msg_tx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_active   (i_link_active),
      .i_link_clear    (i_link_clear),
      .i_port_en       (port_en_r),
      .i_msg_valid     (i_msg_tx_valid),
      .i_msg_class     (i_msg_tx_class),
      .i_msg_data      (i_msg_tx_data),
      .o_msg_credit    (o_msg_tx_credit),
      .o_cred_req_valid(o_cred_req_valid[NUM_MSG_CLASSES-1:0]),
      .o_cred_req_slots(o_cred_req_slots[NUM_MSG_CLASSES-1:0]),
      .i_cred_gnt      (i_cred_gnt[NUM_MSG_CLASSES-1:0]),
      .o_wr_valid      (mtx_wr_valid),
      .o_wr_count      (mtx_wr_count),
      .o_wr_slots      (mtx_wr_slots),
      .o_wr_end        (mtx_wr_end),
      .i_wr_ready      (mtx_wr_ready),
      .o_discard       (mtx_discard)
  );

  hsd_slot_queue #(
      .DEPTH(EGR_DEPTH)
  ) u_msg_egr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_link_clear),
      .i_wr_valid   (mtx_wr_valid),
      .i_wr_count   (mtx_wr_count),
      .i_wr_slots   (mtx_wr_slots),
      .i_wr_end     (mtx_wr_end),
      .o_wr_ready   (mtx_wr_ready),
      .o_chunk_valid(o_egr_valid[EGR_MSG]),
      .o_chunk_more (o_egr_more[EGR_MSG]),
      .o_chunk_count(o_egr_count[EGR_MSG]),
      .o_chunk_slots(o_egr_slots[EGR_MSG]),
      .i_chunk_take (i_egr_take[EGR_MSG]),
      .i_chunk_short(i_egr_short)
  );

  // ==========================================================================
  // Stream transmit
  // ==========================================================================

  logic         stx_wr_valid;
  logic   [2:0] stx_wr_count;
  chunk_t       stx_wr_slots;
  logic   [3:0] stx_wr_end;
  logic         stx_wr_ready;
  logic   [5:0] stx_discard;

  hsd_msg_stx #(
      .BUF_DEPTH(ST_BUF)
  ) u_st_tx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_active   (i_link_active),
      .i_link_clear    (i_link_clear),
      .i_port_en       (port_en_r),
      .i_tvalid        (i_st_tx_tvalid),
      .o_tready        (o_st_tx_tready),
      .i_tdata         (i_st_tx_tdata),
      .i_tkeep         (i_st_tx_tkeep),
      .i_tlast         (i_st_tx_tlast),
      .o_cred_req_valid(o_cred_req_valid[CRED_STREAM]),
      .o_cred_req_slots(o_cred_req_slots[CRED_STREAM]),
      .i_cred_gnt      (i_cred_gnt[CRED_STREAM]),
      .o_wr_valid      (stx_wr_valid),
      .o_wr_count      (stx_wr_count),
      .o_wr_slots      (stx_wr_slots),
      .o_wr_end        (stx_wr_end),
      .i_wr_ready      (stx_wr_ready),
      .o_discard       (stx_discard)
  );

  hsd_slot_queue #(
      .DEPTH(EGR_DEPTH)
  ) u_st_egr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_link_clear),
      .i_wr_valid   (stx_wr_valid),
      .i_wr_count   (stx_wr_count),
      .i_wr_slots   (stx_wr_slots),
      .i_wr_end     (stx_wr_end),
      .o_wr_ready   (stx_wr_ready),
      .o_chunk_valid(o_egr_valid[EGR_STREAM]),
      .o_chunk_more (o_egr_more[EGR_STREAM]),
      .o_chunk_count(o_egr_count[EGR_STREAM]),
      .o_chunk_slots(o_egr_slots[EGR_STREAM]),
      .i_chunk_take (i_egr_take[EGR_STREAM]),
      .i_chunk_short(i_egr_short)
  );

  // ==========================================================================
  // Message receive
  // ==========================================================================

  logic mun_hdr_valid;
  slot_t mun_hdr;
  logic mun_beat_valid;
  chunk_t mun_beat;
  slot_t mun_beat_hdr;
  // Message beats need no packet end, every message is one beat
  /* verilator lint_off UNUSEDSIGNAL */
  logic mun_beat_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] mrx_discard;

  hsd_msg_unpack u_msg_unpack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_link_clear),
      .i_valid        (i_ing_valid && (i_ing_tag == TAG_MSG)),
      .i_short        (i_ing_short),
      .i_slots        (i_ing_chunk),
      .o_hdr_valid    (mun_hdr_valid),
      .o_hdr          (mun_hdr),
      .o_beat_valid   (mun_beat_valid),
      .o_beat         (mun_beat),
      .o_beat_hdr     (mun_beat_hdr),
      .o_beat_pkt_last(mun_beat_last)
  );

  hsd_msg_rx u_msg_rx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_clear(i_link_clear),
      .i_hdr_valid (mun_hdr_valid),
      .i_hdr       (mun_hdr),
      .i_beat_valid(mun_beat_valid),
      .i_beat      (mun_beat),
      .i_beat_hdr  (mun_beat_hdr),
      .o_msg_valid (o_msg_rx_valid),
      .o_msg_class (o_msg_rx_class),
      .o_msg_data  (o_msg_rx_data),
      .i_msg_credit(i_msg_rx_credit),
      .o_cred_ret  (o_cred_ret[NUM_MSG_CLASSES-1:0]),
      .o_discard   (mrx_discard)
  );

  // ==========================================================================
  // Stream receive
  // ==========================================================================

  logic sun_hdr_valid;
  // Stream headers matter only for their credit, their fields ride with the beats
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t sun_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sun_beat_valid;
  chunk_t sun_beat;
  slot_t sun_beat_hdr;
  logic sun_beat_last;
  logic [7:0] srx_discard;

  hsd_msg_unpack u_st_unpack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_link_clear),
      .i_valid        (i_ing_valid && (i_ing_tag == TAG_STREAM)),
      .i_short        (i_ing_short),
      .i_slots        (i_ing_chunk),
      .o_hdr_valid    (sun_hdr_valid),
      .o_hdr          (sun_hdr),
      .o_beat_valid   (sun_beat_valid),
      .o_beat         (sun_beat),
      .o_beat_hdr     (sun_beat_hdr),
      .o_beat_pkt_last(sun_beat_last)
  );

  hsd_msg_srx u_st_rx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_clear   (i_link_clear),
      .i_hdr_valid    (sun_hdr_valid),
      .i_beat_valid   (sun_beat_valid),
      .i_beat         (sun_beat),
      .i_beat_hdr     (sun_beat_hdr),
      .i_beat_pkt_last(sun_beat_last),
      .o_tvalid       (o_st_rx_tvalid),
      .i_tready       (i_st_rx_tready),
      .o_tdata        (o_st_rx_tdata),
      .o_tkeep        (o_st_rx_tkeep),
      .o_tlast        (o_st_rx_tlast),
      .o_cred_ret     (o_cred_ret[CRED_STREAM]),
      .o_discard      (srx_discard)
  );

  // ==========================================================================
  // Discard events
  // ==========================================================================

  // One event pulse per discarded message or beat, so the counter register
  // counts items rather than link clears.
  logic [DISC_W-1:0] msg_disc_r;
  logic [DISC_W-1:0] st_disc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_disc_r <= '0;
      st_disc_r  <= '0;
    end else begin
      msg_disc_r <= msg_disc_r + DISC_W'(mtx_discard) + DISC_W'(mrx_discard)
                    - DISC_W'(msg_disc_r != '0);
      st_disc_r  <= st_disc_r + DISC_W'(stx_discard) + DISC_W'(srx_discard)
                    - DISC_W'(st_disc_r != '0);
    end
  end

  assign o_evt_msg_discard    = (msg_disc_r != '0);
  assign o_evt_stream_discard = (st_disc_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_active_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_active |-> i_link_up)
  else $error("hsd_msg: link active while not up");
  a_class_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_msg_rx_valid |-> !$isunknown(
      o_msg_rx_class
  ))
  else $error("hsd_msg: message class unknown");
  a_disc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (msg_disc_r < DISC_W'(1000)) && (st_disc_r < DISC_W'(1000)))
  else $error("hsd_msg: discard event backlog near overflow");
`endif

endmodule
