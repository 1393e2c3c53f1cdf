// ============================================================================
// tb_hsd_ram.sv : RAM wrapper testbench with reference memories
// ============================================================================

// ============================================================================
// One-port wrapper and its reference
// ============================================================================

module tb_hsd_ram_1p_check #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 512
) (
    input  logic i_clk,
    output logic o_done,
    output logic o_passed
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned MACRO_ROWS = DEPTH <= 64 ? 64 : 256;
  localparam int unsigned BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  hsd_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // Reference memory and held read data
  logic        [WIDTH-1:0] ref_mem          [DEPTH];
  bit                      ref_known        [DEPTH];
  logic        [WIDTH-1:0] exp_rdata;
  bit                      exp_known = 1'b0;
  bit                      read_seen = 1'b0;

  int unsigned             errors = 0;
  int unsigned             checks = 0;
  int unsigned             reads = 0;
  int unsigned             writes = 0;
  int unsigned             held_checks = 0;
  int unsigned             cross_bank = 0;
  int unsigned             overwritten = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] word;
    for (int i = 0; i < WORDS; i++) word[i*32+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  function automatic int unsigned bank_of(int unsigned address);
    return address / MACRO_ROWS;
  endfunction

  // Address in a bank other than the given one
  function automatic int unsigned other_bank(int unsigned address);
    int unsigned bank;
    int unsigned rows;
    if (BANKS < 2) return $urandom_range(DEPTH - 1);
    bank = (bank_of(address) + $urandom_range(1, BANKS - 1)) % BANKS;
    rows = DEPTH - bank * MACRO_ROWS < MACRO_ROWS ? DEPTH - bank * MACRO_ROWS : MACRO_ROWS;
    return bank * MACRO_ROWS + $urandom_range(rows - 1);
  endfunction

  initial begin
    int unsigned cycles;
    int unsigned pattern;
    int unsigned last_raddr;
    int unsigned last_waddr;
    bit          last_read;
    bit          this_read;
    int unsigned address;
    int unsigned roll;

    cycles     = 20_000;
    pattern    = 0;
    last_raddr = 0;
    last_waddr = 0;
    last_read  = 1'b0;
    void'($value$plusargs("cycles=%d", cycles));
    en    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    o_done   = 1'b0;
    o_passed = 1'b0;

    @(negedge i_clk);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // Check the output of the last edge
      if (read_seen && exp_known) begin
        checks++;
        if (!last_read) held_checks++;
        if (rdata !== exp_rdata) begin
          errors++;
          $error("hsd_ram_1p %0dx%0d cycle %0d: read data %h, expected %h", DEPTH, WIDTH, cycle,
                 rdata, exp_rdata);
        end
      end

      // Pattern of the next few cycles
      if (cycle % 32 == 0) pattern = $urandom_range(3);

      // Next operation
      roll      = $urandom_range(99);
      this_read = 1'b0;
      en        = 1'b0;
      we        = 1'b0;
      case (pattern)
        0: begin  // random mix
          en = roll < 70;
          we = $urandom_range(1);
        end
        1: begin  // back-to-back reads
          en = roll < 90;
          we = roll < 15;
        end
        2: begin  // read, then idle or write
          en = roll < 50;
          we = !last_read || roll < 25;
        end
        default: begin  // fill
          en = roll < 80;
          we = roll < 60;
        end
      endcase

      if (en && we) begin
        // Overwrite the word just read in a quarter of the writes
        address = roll % 4 == 0 && read_seen ? last_raddr : $urandom_range(DEPTH - 1);
        if (read_seen && address == last_raddr) overwritten++;
        addr = ADDR_W'(address);
        wdata = random_word();
        ref_mem[address] = wdata;
        ref_known[address] = 1'b1;
        last_waddr = address;
        writes++;
      end else if (en) begin
        if (pattern == 1 && last_read) address = other_bank(last_raddr);
        else if (roll % 3 == 0) address = last_waddr;
        else address = $urandom_range(DEPTH - 1);
        if (last_read && bank_of(address) != bank_of(last_raddr)) cross_bank++;
        addr       = ADDR_W'(address);
        wdata      = random_word();
        exp_rdata  = ref_mem[address];
        exp_known  = ref_known[address];
        read_seen  = 1'b1;
        this_read  = 1'b1;
        last_raddr = address;
        reads++;
      end else begin
        addr  = ADDR_W'($urandom_range(DEPTH - 1));
        wdata = random_word();
      end
      last_read = this_read;

      @(negedge i_clk);
    end

    en = 1'b0;
    o_passed = errors == 0 && checks >= cycles / 4 && held_checks >= 100 && overwritten >= 20
               && (BANKS < 2 || cross_bank >= 100);
    $display(
        "RESULT 1p   %4d x %4d banks %0d: reads %0d writes %0d checks %0d held %0d overwritten %0d cross-bank %0d errors %0d",
        DEPTH, WIDTH, BANKS, reads, writes, checks, held_checks, overwritten, cross_bank, errors);
    o_done = 1'b1;
  end

endmodule

// ============================================================================
// One-read one-write wrapper and its reference
// ============================================================================

module tb_hsd_ram_1r1w_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 128
) (
    input  logic i_clk,
    output logic o_done,
    output logic o_passed
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned MACRO_ROWS = DEPTH <= 32 ? 32 : DEPTH <= 64 ? 64 : 128;
  localparam int unsigned BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  hsd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // Reference memory and held read data
  logic        [WIDTH-1:0] ref_mem          [DEPTH];
  bit                      ref_known        [DEPTH];
  logic        [WIDTH-1:0] exp_rdata;
  bit                      exp_known = 1'b0;
  bit                      read_seen = 1'b0;

  int unsigned             errors = 0;
  int unsigned             checks = 0;
  int unsigned             reads = 0;
  int unsigned             writes = 0;
  int unsigned             held_checks = 0;
  int unsigned             cross_bank = 0;
  int unsigned             collisions = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] word;
    for (int i = 0; i < WORDS; i++) word[i*32+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  function automatic int unsigned bank_of(int unsigned address);
    return address / MACRO_ROWS;
  endfunction

  // Address in a bank other than the given one
  function automatic int unsigned other_bank(int unsigned address);
    int unsigned bank;
    int unsigned rows;
    if (BANKS < 2) return $urandom_range(DEPTH - 1);
    bank = (bank_of(address) + $urandom_range(1, BANKS - 1)) % BANKS;
    rows = DEPTH - bank * MACRO_ROWS < MACRO_ROWS ? DEPTH - bank * MACRO_ROWS : MACRO_ROWS;
    return bank * MACRO_ROWS + $urandom_range(rows - 1);
  endfunction

  initial begin
    int unsigned cycles;
    int unsigned pattern;
    int unsigned last_raddr;
    int unsigned last_waddr;
    bit          last_read;
    int unsigned write_address;
    int unsigned read_address;
    int unsigned roll;

    cycles     = 20_000;
    pattern    = 0;
    last_raddr = 0;
    last_waddr = 0;
    last_read  = 1'b0;
    void'($value$plusargs("cycles=%d", cycles));
    we    = 1'b0;
    re    = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    o_done   = 1'b0;
    o_passed = 1'b0;

    @(negedge i_clk);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // Check the output of the last edge
      if (read_seen && exp_known) begin
        checks++;
        if (!last_read) held_checks++;
        if (rdata !== exp_rdata) begin
          errors++;
          $error("hsd_ram_1r1w %0dx%0d cycle %0d: read data %h, expected %h", DEPTH, WIDTH, cycle,
                 rdata, exp_rdata);
        end
      end

      // Pattern of the next few cycles
      if (cycle % 32 == 0) pattern = $urandom_range(3);

      // Next operations
      roll = $urandom_range(99);
      case (pattern)
        0: begin  // random mix
          we = $urandom_range(99) < 50;
          re = $urandom_range(99) < 50;
        end
        1: begin  // back-to-back reads with writes alongside
          we = $urandom_range(99) < 40;
          re = $urandom_range(99) < 95;
        end
        2: begin  // read, then idle cycles
          we = $urandom_range(99) < 30;
          re = !last_read && $urandom_range(99) < 40;
        end
        default: begin  // read and write of one address
          we = $urandom_range(99) < 80;
          re = $urandom_range(99) < 80;
        end
      endcase

      write_address = $urandom_range(DEPTH - 1);
      if (pattern == 1 && last_read) read_address = other_bank(last_raddr);
      else if (roll < 30) read_address = last_waddr;
      else read_address = $urandom_range(DEPTH - 1);

      // Same address on both ports, the read sees the old word
      if (we && re && (pattern == 3 || roll < 10)) begin
        write_address = last_waddr;
        read_address  = last_waddr;
      end

      waddr = ADDR_W'(write_address);
      raddr = ADDR_W'(read_address);
      wdata = random_word();

      if (re) begin
        if (last_read && bank_of(read_address) != bank_of(last_raddr)) cross_bank++;
        exp_rdata  = ref_mem[read_address];
        exp_known  = ref_known[read_address];
        read_seen  = 1'b1;
        last_raddr = read_address;
        reads++;
      end
      if (we) begin
        if (re && read_address == write_address && exp_known) collisions++;
        ref_mem[write_address] = wdata;
        ref_known[write_address] = 1'b1;
        last_waddr = write_address;
        writes++;
      end
      last_read = re;

      @(negedge i_clk);
    end

    we = 1'b0;
    re = 1'b0;
    o_passed = errors == 0 && checks >= cycles / 4 && held_checks >= 100 && collisions >= 100
               && (BANKS < 2 || cross_bank >= 100);
    $display(
        "RESULT 1r1w %4d x %4d banks %0d: reads %0d writes %0d checks %0d held %0d same-address %0d cross-bank %0d errors %0d",
        DEPTH, WIDTH, BANKS, reads, writes, checks, held_checks, collisions, cross_bank, errors);
    o_done = 1'b1;
  end

endmodule

// ============================================================================
// Top: every size of the design, small and boundary sizes
// ============================================================================

module tb_hsd_ram;

  localparam int unsigned SIZES_1P = 5;
  localparam int unsigned SIZES_1R1W = 14;
  localparam int unsigned CHECKERS = SIZES_1P + SIZES_1R1W;

  // DEPTH, WIDTH. Packed, because Verilator takes no element of an unpacked
  // parameter array as a constant.
  localparam bit [0:SIZES_1P-1][0:1][31:0] SIZE_1P = '{
      '{256, 512},  // replay buffer
      '{64, 128},  // narrow macro
      '{512, 300},  // two banks, partial column
      '{64, 64},  // 4,096 bits, flops
      '{16, 64}  // flops
  };

  localparam bit [0:SIZES_1R1W-1][0:1][31:0] SIZE_1R1W = '{
      '{128, 577},  // stream receive queue
      '{128, 512},  // message receive queue, write data queue
      '{32, 512},  // message queues, beat buffers
      '{256, 512},  // read data buffer
      '{256, 19},  // read data buffer sideband
      '{128, 65},  // write data queue sideband
      '{16, 117},  // request queue bank, flops
      '{16, 18},  // response queue bank, flops
      '{32, 1},  // beat buffer sideband, flops
      '{64, 100},  // 64-row macro
      '{48, 90},  // partial 64-row macro
      '{200, 70},  // partial second bank
      '{512, 64},  // four banks
      '{32, 128}  // 4,096 bits, flops
  };

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic [CHECKERS-1:0] done;
  logic [CHECKERS-1:0] passed;

  for (genvar i = 0; i < SIZES_1P; i++) begin : g_1p
    tb_hsd_ram_1p_check #(
        .DEPTH(SIZE_1P[i][0]),
        .WIDTH(SIZE_1P[i][1])
    ) u_check (
        .i_clk   (clk),
        .o_done  (done[i]),
        .o_passed(passed[i])
    );
  end

  for (genvar i = 0; i < SIZES_1R1W; i++) begin : g_1r1w
    tb_hsd_ram_1r1w_check #(
        .DEPTH(SIZE_1R1W[i][0]),
        .WIDTH(SIZE_1R1W[i][1])
    ) u_check (
        .i_clk   (clk),
        .o_done  (done[SIZES_1P+i]),
        .o_passed(passed[SIZES_1P+i])
    );
  end

  // Watchdog
  int unsigned cycle = 0;
  int unsigned limit = 20_000;

  initial begin
    void'($value$plusargs("cycles=%d", limit));
    limit += 1_000;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > limit) $fatal(1, "tb_hsd_ram: watchdog at cycle %0d", cycle);
  end

  // Verdict
  initial begin
    wait (done === '1);
`ifdef HSD_RAM_MACROS
    $display("RESULT branch: macros above 4,096 bits");
`else
    $display("RESULT branch: flops");
`endif
    if (passed === '1) $display("TEST PASSED");
    else
      $error(
          "tb_hsd_ram: %0d of %0d sizes failed or fell short of their checks",
          CHECKERS - $countones(
              passed
          ),
          CHECKERS
      );
    $finish;
  end

endmodule
