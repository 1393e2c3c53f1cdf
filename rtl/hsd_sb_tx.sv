// ============================================================================
// hsd_sb_tx.sv : sideband frame serializer with CRC-32
// ============================================================================

module hsd_sb_tx
  import hsd_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_start,
    input  sb_msg_t i_msg,
    output logic    o_ready,
    output logic    o_sb_clk,
    output logic    o_sb_data
);

  localparam int unsigned FRAME_BITS = SB_FRAME_W + SB_GAP_BITS;
  localparam int unsigned FRAME_CYCLES = FRAME_BITS * SB_BIT_CYCLES;
  localparam int unsigned DATA_CYCLES = SB_FRAME_W * SB_BIT_CYCLES;
  localparam int unsigned CNT_W = $clog2(FRAME_CYCLES);
  localparam int unsigned PHASE_W = $clog2(SB_BIT_CYCLES);
  localparam int unsigned BIT_W = CNT_W - PHASE_W;
  localparam int unsigned CLK_HIGH = SB_BIT_CYCLES / 2;

  logic                busy_r;
  logic [   CNT_W-1:0] count_r;
  logic [SB_MSG_W-1:0] shift_r;
  crc_t                crc_r;
  logic                sb_clk_r;
  logic                sb_data_r;

  logic [ PHASE_W-1:0] phase;
  logic [   BIT_W-1:0] bit_index;
  logic                in_data;
  logic                in_crc;
  logic                next_bit;
  logic                crc_feedback;

  assign phase        = count_r[PHASE_W-1:0];
  assign bit_index    = count_r[CNT_W-1:PHASE_W];
  assign in_data      = busy_r && (int'(count_r) < DATA_CYCLES);
  assign in_crc       = (int'(bit_index) >= SB_MSG_W);

  // The CRC register is sent inverted, least significant bit first, which is
  // zlib's byte order for the stored value.
  assign next_bit     = in_crc ? !crc_r[0] : shift_r[0];
  assign crc_feedback = crc_r[0] ^ shift_r[0];

  // Frame counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
    end else if (!busy_r) begin
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= '0;
      end
    end else begin
      if (int'(count_r) == FRAME_CYCLES - 1) begin
        busy_r  <= 1'b0;
        count_r <= '0;
      end else begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  // Message and CRC shifters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r <= '0;
      crc_r   <= CRC32_INIT;
    end else if (!busy_r) begin
      if (i_start) begin
        shift_r <= i_msg;
        crc_r   <= CRC32_INIT;
      end
    end else if (in_data && (phase == '0)) begin
      if (in_crc) begin
        crc_r <= crc_r >> 1;
      end else begin
        shift_r <= shift_r >> 1;
        crc_r   <= crc_feedback ? ((crc_r >> 1) ^ CRC32_POLY_REFL) : (crc_r >> 1);
      end
    end
  end

  // Wire outputs: data changes with the falling clock edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sb_clk_r  <= 1'b0;
      sb_data_r <= 1'b0;
    end else if (in_data) begin
      if (phase == '0) begin
        sb_clk_r  <= 1'b0;
        sb_data_r <= next_bit;
      end else if (int'(phase) == CLK_HIGH) begin
        sb_clk_r <= 1'b1;
      end
    end else begin
      sb_clk_r  <= 1'b0;
      sb_data_r <= 1'b0;
    end
  end

  assign o_ready   = !busy_r;
  assign o_sb_clk  = sb_clk_r;
  assign o_sb_data = sb_data_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_clk_idle_in_gap: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    !busy_r |=> !sb_clk_r)
    else $error("hsd_sb_tx: clock toggles outside a frame");
  a_data_stable_high: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    $rose(sb_clk_r) |-> $stable(sb_data_r))
    else $error("hsd_sb_tx: data changes at the rising clock edge");
`endif
  // verilog_format: on

endmodule
