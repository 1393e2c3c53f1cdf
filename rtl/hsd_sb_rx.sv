// ============================================================================
// hsd_sb_rx.sv : sideband frame deserializer and CRC check
// ============================================================================

module hsd_sb_rx
  import hsd_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_sb_clk,
    input  logic    i_sb_data,
    output logic    o_valid,
    output sb_msg_t o_msg,
    output logic    o_crc_err
);

  localparam int unsigned IDLE_CYCLES = SB_GAP_BITS * SB_BIT_CYCLES;
  localparam int unsigned IDLE_W = $clog2(IDLE_CYCLES);
  localparam int unsigned COUNT_W = $clog2(SB_FRAME_W + 2);
  localparam int unsigned COUNT_MAX = (1 << COUNT_W) - 1;

  logic                     sb_clk_sync;
  logic                     sb_data_sync;
  logic                     sb_clk_prev_r;
  logic                     rise;

  logic    [SB_FRAME_W-1:0] shift_r;
  logic    [   COUNT_W-1:0] count_r;
  logic    [    IDLE_W-1:0] idle_r;
  crc_t                     crc_r;
  logic                     valid_r;
  logic                     crc_err_r;
  sb_msg_t                  msg_r;

  logic                     frame_end;
  logic                     frame_good;
  logic                     crc_feedback;

  // Wire synchronizers
  hsd_sync u_sync_clk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_sb_clk),
      .o_sync (sb_clk_sync)
  );

  hsd_sync u_sync_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_sb_data),
      .o_sync (sb_data_sync)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sb_clk_prev_r <= 1'b0;
    else sb_clk_prev_r <= sb_clk_sync;
  end

  assign rise         = sb_clk_sync && !sb_clk_prev_r;

  // A frame closes after eight bit times without a rising clock edge
  assign frame_end    = !rise && (count_r != '0) && (int'(idle_r) == IDLE_CYCLES - 1);
  assign frame_good   = (int'(count_r) == SB_FRAME_W) && (shift_r[SB_FRAME_W-1:SB_MSG_W] == ~crc_r);
  assign crc_feedback = crc_r[0] ^ sb_data_sync;

  // Bit counter and idle timer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      idle_r  <= '0;
    end else if (rise) begin
      if (int'(count_r) != COUNT_MAX) count_r <= count_r + 1'b1;
      idle_r <= '0;
    end else if (frame_end) begin
      count_r <= '0;
      idle_r  <= '0;
    end else if (count_r != '0) begin
      idle_r <= idle_r + 1'b1;
    end
  end

  // Shift register and running CRC over the message bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r <= '0;
      crc_r   <= CRC32_INIT;
    end else if (rise) begin
      shift_r <= {sb_data_sync, shift_r[SB_FRAME_W-1:1]};
      if (int'(count_r) < SB_MSG_W) begin
        crc_r <= crc_feedback ? ((crc_r >> 1) ^ CRC32_POLY_REFL) : (crc_r >> 1);
      end
    end else if (frame_end) begin
      crc_r <= CRC32_INIT;
    end
  end

  // Delivery
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= 1'b0;
      crc_err_r <= 1'b0;
      msg_r     <= '0;
    end else begin
      valid_r   <= frame_end && frame_good;
      crc_err_r <= frame_end && !frame_good;
      if (frame_end && frame_good) msg_r <= shift_r[SB_MSG_W-1:0];
    end
  end

  assign o_valid   = valid_r;
  assign o_msg     = msg_r;
  assign o_crc_err = crc_err_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_outcome: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !(valid_r && crc_err_r))
    else $error("hsd_sb_rx: frame both delivered and dropped");
  a_count_clears: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    frame_end |=> (count_r == '0))
    else $error("hsd_sb_rx: bit counter not cleared at frame end");
`endif
  // verilog_format: on

endmodule
