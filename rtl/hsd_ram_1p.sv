// ============================================================================
// hsd_ram_1p.sv : single-port RAM wrapper
// ============================================================================

module hsd_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef HSD_RAM_MACROS
  localparam bit MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit MACRO = 1'b0;
`endif

  // Macro shape (fakeram7_64x256 or fakeram7_256x256)
  localparam int unsigned MACRO_DEPTH = DEPTH <= 64 ? 64 : 256;
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;

  if (MACRO) begin : g_macro
    logic [COLUMNS*MACRO_W-1:0] wdata;
    logic [COLUMNS*MACRO_W-1:0] rdata     [BANKS];
    logic [   MACRO_ADDR_W-1:0] row;
    logic [         BANK_W-1:0] bank;
    logic [         BANK_W-1:0] rd_bank_r;

    assign wdata = (COLUMNS * MACRO_W)'(i_wdata);

    if (BANKS > 1) begin : g_banked
      assign row  = i_addr[MACRO_ADDR_W-1:0];
      assign bank = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign row  = MACRO_ADDR_W'(i_addr);
      assign bank = '0;
    end

    // Bank of the last read, selects the output until the next read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) rd_bank_r <= bank;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic               bank_en;
        logic [MACRO_W-1:0] cell_rdata;

        assign bank_en = i_en && (bank == BANK_W'(b));
        assign rdata[b][c*MACRO_W+:MACRO_W] = cell_rdata;

        if (MACRO_DEPTH == 64) begin : g_64
          fakeram7_64x256 u_cell (
              .clk    (i_clk),
              .ce_in  (bank_en),
              .we_in  (i_we),
              .addr_in(row),
              .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (cell_rdata)
          );
        end else begin : g_256
          fakeram7_256x256 u_cell (
              .clk    (i_clk),
              .ce_in  (bank_en),
              .we_in  (i_we),
              .addr_in(row),
              .wd_in  (wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (cell_rdata)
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
    // one. A write leaves the read data unchanged, as the macros do.
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("hsd_ram_1p: address out of range");
`endif

endmodule
