// ============================================================================
// hsd_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module hsd_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef HSD_RAM_MACROS
  localparam bit MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit MACRO = 1'b0;
`endif

  // Macro shape (fakeregfile_32x46, fakeregfile_64x64 or fakeregfile_128x64)
  localparam int unsigned MACRO_DEPTH = DEPTH <= 32 ? 32 : DEPTH <= 64 ? 64 : 128;
  localparam int unsigned MACRO_W = MACRO_DEPTH == 32 ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;

  if (MACRO) begin : g_macro
    logic [COLUMNS*MACRO_W-1:0] wdata;
    logic [COLUMNS*MACRO_W-1:0] rdata     [BANKS];
    logic [   MACRO_ADDR_W-1:0] wr_row;
    logic [   MACRO_ADDR_W-1:0] rd_row;
    logic [         BANK_W-1:0] wr_bank;
    logic [         BANK_W-1:0] rd_bank;
    logic [         BANK_W-1:0] rd_bank_r;

    assign wdata = (COLUMNS * MACRO_W)'(i_wdata);

    if (BANKS > 1) begin : g_banked
      assign wr_row  = i_waddr[MACRO_ADDR_W-1:0];
      assign rd_row  = i_raddr[MACRO_ADDR_W-1:0];
      assign wr_bank = i_waddr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_bank = i_raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign wr_row  = MACRO_ADDR_W'(i_waddr);
      assign rd_row  = MACRO_ADDR_W'(i_raddr);
      assign wr_bank = '0;
      assign rd_bank = '0;
    end

    // Bank of the last read, selects the output until the next read
    always_ff @(posedge i_clk) begin
      if (i_re) rd_bank_r <= rd_bank;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic               bank_we;
        logic               bank_re;
        logic [MACRO_W-1:0] cell_rdata;

        assign bank_we = i_we && (wr_bank == BANK_W'(b));
        assign bank_re = i_re && (rd_bank == BANK_W'(b));
        assign rdata[b][c*MACRO_W+:MACRO_W] = cell_rdata;

        if (MACRO_DEPTH == 32) begin : g_32
          fakeregfile_32x46 u_cell (
              .wclk     (i_clk),
              .wen_in   (bank_we),
              .waddr_in (wr_row),
              .wdata_in (wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (bank_re),
              .raddr_in (rd_row),
              .rdata_out(cell_rdata)
          );
        end else if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_cell (
              .wclk     (i_clk),
              .wen_in   (bank_we),
              .waddr_in (wr_row),
              .wdata_in (wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (bank_re),
              .raddr_in (rd_row),
              .rdata_out(cell_rdata)
          );
        end else begin : g_128
          fakeregfile_128x64 u_cell (
              .wclk     (i_clk),
              .wen_in   (bank_we),
              .waddr_in (wr_row),
              .wdata_in (wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (bank_re),
              .raddr_in (rd_row),
              .rdata_out(cell_rdata)
          );
        end
      end
    end

    // Bank select by compare, so that a bank index past the last bank reads
    // bank 0 instead of past the end of the array
    logic [COLUMNS*MACRO_W-1:0] bank_rdata;

    always_comb begin
      bank_rdata = rdata[0];
      for (int b = 1; b < BANKS; b++) begin
        if (rd_bank_r == BANK_W'(b)) bank_rdata = rdata[b];
      end
    end

    assign o_rdata = bank_rdata[WIDTH-1:0];

  end else begin : g_flops
    // Read data follows one cycle after a read and is held until the next
    // one. A read of the address written in the same cycle returns the old
    // word, so callers must not rely on write-through.
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) rdata_r <= mem[i_raddr];
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH))
  else $error("hsd_ram_1r1w: write address out of range");
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH))
  else $error("hsd_ram_1r1w: read address out of range");
`endif

endmodule
