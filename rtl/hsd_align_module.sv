// ============================================================================
// hsd_align_module.sv : module delay line of a bonded link
// ============================================================================

module hsd_align_module
  import hsd_pkg::*;
#(
    parameter  int unsigned MAX_DELAY = 16,
    localparam int unsigned DELAY_W   = $clog2(MAX_DELAY + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic       [DELAY_W-1:0] i_delay,
    input  phy_words_t               i_word,
    input  phy_mask_t                i_marker,
    input  phy_mask_t                i_valid,
    output phy_words_t               o_word,
    output phy_mask_t                o_marker,
    output phy_mask_t                o_valid
);

  localparam int unsigned DEPTH = MAX_DELAY;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    phy_words_t word;
    phy_mask_t  marker;
    phy_mask_t  valid;
  } entry_t;

  // --------------------------------------------------------------------------
  // Line
  // --------------------------------------------------------------------------
  // A word written in cycle t is read in cycle t + delay - 1 and registered,
  // so it leaves in cycle t + delay + 1. Delays 0 and 1 would read the word
  // being written and take the flop paths instead.
  entry_t              entry_in;
  entry_t              entry_d1_r;
  entry_t              ram_rdata;
  logic   [ADDR_W-1:0] waddr_r;
  logic   [ADDR_W-1:0] raddr;
  logic   [FILL_W-1:0] fill_r;
  logic                filled;

  assign entry_in = '{word: i_word, marker: i_marker, valid: i_valid};
  assign raddr    = waddr_r + ADDR_W'(1) - ADDR_W'(i_delay);
  assign filled   = (fill_r == FILL_W'(DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waddr_r <= '0;
      fill_r  <= '0;
    end else begin
      waddr_r <= waddr_r + 1'b1;
      if (!filled) fill_r <= fill_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_d1_r <= entry_in;
  end

  hsd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (1'b1),
      .i_waddr(waddr_r),
      .i_wdata(entry_in),
      .i_re   (1'b1),
      .i_raddr(raddr),
      .o_rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  // The RAM holds no reset, so its flags count only once every entry has
  // been written since reset.
  entry_t     out_nxt;
  phy_words_t out_word_r;
  phy_mask_t  out_marker_r;
  phy_mask_t  out_valid_r;

  always_comb begin
    if (i_delay == '0) begin
      out_nxt = entry_in;
    end else if (i_delay == DELAY_W'(1)) begin
      out_nxt = entry_d1_r;
    end else begin
      out_nxt = ram_rdata;
      if (!filled) begin
        out_nxt.marker = '0;
        out_nxt.valid  = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_marker_r <= '0;
      out_valid_r  <= '0;
    end else begin
      out_marker_r <= out_nxt.marker;
      out_valid_r  <= out_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    out_word_r <= out_nxt.word;
  end

  assign o_word   = out_word_r;
  assign o_marker = out_marker_r;
  assign o_valid  = out_valid_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_delay_range: assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
    int'(i_delay) <= MAX_DELAY)
    else $error("hsd_align_module: delay %0d out of range", i_delay);
  // verilog_format: on
`endif

endmodule
