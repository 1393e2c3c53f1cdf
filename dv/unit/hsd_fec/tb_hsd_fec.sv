// ============================================================================
// tb_hsd_fec.sv : lane FEC testbench with code model
// ============================================================================

module tb_hsd_fec;
  import hsd_pkg::*;
  import hsd_fec_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned FULL_N = 34;
  localparam int unsigned HALF_N = 18;
  localparam int unsigned PARITY = 16;
  localparam int unsigned WORDS = 2;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                             clk = 1'b0;
  logic                             rst_n;
  logic                             half;
  logic                             code;
  data_words_t                      word;
  word_t                            pass;
  data_words_t                      err_word;
  word_t                            err_parity;
  logic        [NUM_DATA_LANES-1:0] valid;
  logic        [NUM_DATA_LANES-1:0] marker;
  logic                             parity_valid;
  logic                             skip;
  data_words_t                      enc_word;
  word_t                            enc_parity;
  data_words_t                      dec_word;
  logic        [NUM_DATA_LANES-1:0] dec_valid;
  logic        [NUM_DATA_LANES-1:0] dec_marker;
  word_t                            dec_parity;
  logic                             dec_coded;
  fec_flags_t                       dec_corrected;
  fec_flags_t                       dec_uncorrectable;
  fec_lanes_t  [         WORDS-1:0] dec_fix_lanes;

  always #5 clk = !clk;

  hsd_fec_pair u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_half         (half),
      .i_code         (code),
      .i_word         (word),
      .i_pass         (pass),
      .i_err_word     (err_word),
      .i_err_parity   (err_parity),
      .i_valid        (valid),
      .i_marker       (marker),
      .i_parity_valid (parity_valid),
      .i_skip         (skip),
      .o_enc_word     (enc_word),
      .o_enc_parity   (enc_parity),
      .o_word         (dec_word),
      .o_valid        (dec_valid),
      .o_marker       (dec_marker),
      .o_parity       (dec_parity),
      .o_coded        (dec_coded),
      .o_corrected    (dec_corrected),
      .o_uncorrectable(dec_uncorrectable),
      .o_fix_lanes    (dec_fix_lanes)
  );

  // ==========================================================================
  // Code model
  // ==========================================================================
  // Products by carry-less multiplication and reduction, check symbols by
  // polynomial division, syndromes by Horner's rule and the error position
  // by a search over the powers of alpha.

  typedef logic [7:0] sym_t;
  typedef sym_t codeword_t[FULL_N];

  typedef enum int {
    CLEAN,
    FIXED,
    FAILED
  } verdict_e;

  function automatic sym_t m_mul(input sym_t a, input sym_t b);
    logic [14:0] wide;
    wide = '0;
    for (int i = 0; i < 8; i++) if (b[i]) wide = wide ^ (15'(a) << i);
    for (int i = 14; i >= 8; i--) if (wide[i]) wide = wide ^ (15'(9'h11D) << (i - 8));
    return wide[7:0];
  endfunction

  function automatic int m_length(input logic half_mode);
    return half_mode ? HALF_N : FULL_N;
  endfunction

  function automatic int m_lane(input int position);
    return (position < 2) ? PARITY : position / 2 - 1;
  endfunction

  function automatic int m_byte(input int position, input int codeword);
    return 2 * (position % 2) + codeword;
  endfunction

  function automatic sym_t m_get(input data_words_t lanes, input word_t parity, input int codeword,
                                 input int position);
    int lane;
    int index;
    lane  = m_lane(position);
    index = m_byte(position, codeword);
    if (lane == PARITY) return parity[8*index+:8];
    return lanes[lane][8*index+:8];
  endfunction

  task automatic m_put(inout data_words_t lanes, inout word_t parity, input int codeword,
                       input int position, input sym_t value);
    int lane;
    int index;
    lane  = m_lane(position);
    index = m_byte(position, codeword);
    if (lane == PARITY) parity[8*index+:8] = value;
    else lanes[lane][8*index+:8] = value;
  endtask

  // Remainder of m(x) x^2 divided by g(x) = (x + 1)(x + alpha)
  function automatic word_t m_encode(input data_words_t lanes, input logic half_mode);
    sym_t  g0;
    sym_t  g1;
    word_t parity;
    g0     = 8'h02;
    g1     = 8'h01 ^ 8'h02;
    parity = '0;
    for (int w = 0; w < WORDS; w++) begin
      sym_t r0;
      sym_t r1;
      r0 = '0;
      r1 = '0;
      for (int i = m_length(half_mode) - 1; i >= 2; i--) begin
        sym_t feedback;
        feedback = m_get(lanes, '0, w, i) ^ r1;
        r1       = r0 ^ m_mul(feedback, g1);
        r0       = m_mul(feedback, g0);
      end
      parity[8*m_byte(0, w)+:8] = r0;
      parity[8*m_byte(1, w)+:8] = r1;
    end
    return parity;
  endfunction

  function automatic verdict_e m_decode(inout codeword_t cw, input int n, output int position,
                                        output sym_t s0, output sym_t s1);
    sym_t power;
    s0       = '0;
    s1       = '0;
    position = -1;
    for (int i = n - 1; i >= 0; i--) begin
      s0 = s0 ^ cw[i];
      s1 = m_mul(s1, 8'h02) ^ cw[i];
    end
    if (s0 == '0 && s1 == '0) return CLEAN;
    if (s0 == '0 || s1 == '0) return FAILED;
    power = s0;
    for (int j = 0; j < 255; j++) begin
      if (power == s1) begin
        if (j >= n) return FAILED;
        cw[j]    = cw[j] ^ s0;
        position = j;
        return FIXED;
      end
      power = m_mul(power, 8'h02);
    end
    return FAILED;
  endfunction

  // ==========================================================================
  // Expected outputs
  // ==========================================================================

  typedef struct {
    data_words_t               word;
    word_t                     parity;
    logic [NUM_DATA_LANES-1:0] valid;
    logic [NUM_DATA_LANES-1:0] marker;
    logic                      coded;
    fec_flags_t                corrected;
    fec_flags_t                uncorrectable;
    fec_lanes_t [WORDS-1:0]    fix_lanes;
  } dec_out_t;

  // Outcome counts of coded codewords by number of symbol errors
  int unsigned stat_clean;
  int unsigned stat_single;
  int unsigned stat_double_s0_zero;
  int unsigned stat_double_failed;
  int unsigned stat_double_miscorrected;
  int unsigned stat_multi_failed;
  int unsigned stat_multi_miscorrected;
  int unsigned stat_multi_undetected;
  int unsigned stat_parity_fixed;
  int unsigned stat_uncoded;
  int unsigned stat_invalid;
  int unsigned stat_outside_noise;
  int unsigned stat_bursts;
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic dec_out_t zero_out();
    dec_out_t out;
    out.word          = '0;
    out.parity        = '0;
    out.valid         = '0;
    out.marker        = '0;
    out.coded         = 1'b0;
    out.corrected     = '0;
    out.uncorrectable = '0;
    out.fix_lanes     = '0;
    return out;
  endfunction

  // One decoder input cycle, with the word sent before the channel
  task automatic model_decoder(
      input data_words_t sent_word, input word_t sent_parity, input data_words_t rx_word,
      input word_t rx_parity, input logic half_mode, input logic code_in,
      input logic [NUM_DATA_LANES-1:0] valid_in, input logic [NUM_DATA_LANES-1:0] marker_in,
      input logic parity_valid_in, output dec_out_t out);
    logic [NUM_DATA_LANES-1:0] map;
    int                        n;
    map        = half_mode ? 16'h00FF : 16'hFFFF;
    n          = m_length(half_mode);
    out        = zero_out();
    out.word   = rx_word;
    out.parity = rx_parity;
    out.valid  = valid_in;
    out.marker = marker_in;
    out.coded  = code_in && ((valid_in & map) == map) && parity_valid_in;
    if (code_in && !out.coded) stat_invalid++;
    if (!code_in) stat_uncoded++;
    if (half_mode && code_in) begin
      for (int l = NUM_HALF_LANES; l < NUM_DATA_LANES; l++) begin
        if (rx_word[l] != sent_word[l]) begin
          stat_outside_noise++;
          break;
        end
      end
    end
    if (!out.coded) return;

    for (int w = 0; w < WORDS; w++) begin
      codeword_t cw;
      codeword_t original;
      verdict_e  verdict;
      int        position;
      int        wrong;
      sym_t      s0;
      sym_t      s1;
      wrong = 0;
      for (int i = 0; i < FULL_N; i++) begin
        cw[i]       = m_get(rx_word, rx_parity, w, i);
        original[i] = m_get(sent_word, sent_parity, w, i);
        if (i < n && cw[i] != original[i]) wrong++;
      end
      verdict = m_decode(cw, n, position, s0, s1);
      for (int i = 0; i < n; i++) m_put(out.word, out.parity, w, i, cw[i]);
      out.corrected[w]     = (verdict == FIXED);
      out.uncorrectable[w] = (verdict == FAILED);
      if (verdict == FIXED) out.fix_lanes[w][m_lane(position)] = 1'b1;

      // The model itself must restore every single error and detect every
      // double error. Three errors can form another codeword.
      if (wrong == 0) begin
        if (verdict != CLEAN) fail("model: clean codeword not accepted");
        stat_clean++;
      end else if (wrong == 1) begin
        bit restored;
        restored = (verdict == FIXED);
        for (int i = 0; i < n; i++) if (cw[i] != original[i]) restored = 0;
        if (!restored) fail("model: single error not restored");
        stat_single++;
        if (position < 2) stat_parity_fixed++;
      end else begin
        if (wrong == 2) begin
          if (verdict == CLEAN) fail("model: double error taken as clean");
          if (s0 == '0) stat_double_s0_zero++;
          else if (verdict == FAILED) stat_double_failed++;
          else stat_double_miscorrected++;
        end else begin
          if (verdict == FAILED) stat_multi_failed++;
          else if (verdict == FIXED) stat_multi_miscorrected++;
          else stat_multi_undetected++;
        end
      end
    end
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================

  data_words_t exp_enc_word;
  word_t       exp_enc_parity;
  dec_out_t    exp_dec;
  dec_out_t    exp_stage;
  logic        prev_half;
  logic        prev_code;
  bit          checking;

  task automatic check_eq(input string what, input logic [NUM_DATA_LANES*WORD_W-1:0] seen,
                          input logic [NUM_DATA_LANES*WORD_W-1:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s seen %h expected %h", what, seen, expected));
  endtask

  always @(posedge clk) begin
    cycle++;

    // Outputs of the previous edge
    if (checking) begin
      check_eq("enc_word", enc_word, exp_enc_word);
      check_eq("enc_parity", 512'(enc_parity), 512'(exp_enc_parity));
      check_eq("dec_word", dec_word, exp_dec.word);
      check_eq("dec_parity", 512'(dec_parity), 512'(exp_dec.parity));
      check_eq("dec_valid", 512'(dec_valid), 512'(exp_dec.valid));
      check_eq("dec_marker", 512'(dec_marker), 512'(exp_dec.marker));
      check_eq("dec_coded", 512'(dec_coded), 512'(exp_dec.coded));
      check_eq("dec_corrected", 512'(dec_corrected), 512'(exp_dec.corrected));
      check_eq("dec_uncorrectable", 512'(dec_uncorrectable), 512'(exp_dec.uncorrectable));
      check_eq("dec_fix_lanes", 512'(dec_fix_lanes), 512'(exp_dec.fix_lanes));
    end

    // Expected results of this edge
    if (!rst_n) begin
      exp_enc_word   = '0;
      exp_enc_parity = '0;
      exp_dec        = zero_out();
      exp_stage      = zero_out();
      prev_half      = 1'b0;
      prev_code      = 1'b0;
    end else begin
      exp_dec = exp_stage;
      model_decoder(exp_enc_word, exp_enc_parity, exp_enc_word ^ err_word,
                    exp_enc_parity ^ err_parity, prev_half, prev_code && !skip, valid, marker,
                    parity_valid, exp_stage);
      exp_enc_word   = word;
      exp_enc_parity = code ? m_encode(word, half) : pass;
      prev_half      = half;
      prev_code      = code;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef struct {
    logic                      half;
    logic                      code;
    data_words_t               word;
    word_t                     pass;
    data_words_t               err_word;
    word_t                     err_parity;
    logic [NUM_DATA_LANES-1:0] valid;
    logic [NUM_DATA_LANES-1:0] marker;
    logic                      parity_valid;
    logic                      skip;
  } record_t;

  // The channel of a record applies to its encoded word, one cycle after
  // the record enters the encoder
  record_t pending;

  task automatic send(input record_t rec);
    @(negedge clk);
    half         = rec.half;
    code         = rec.code;
    word         = rec.word;
    pass         = rec.pass;
    err_word     = pending.err_word;
    err_parity   = pending.err_parity;
    valid        = pending.valid;
    marker       = pending.marker;
    parity_valid = pending.parity_valid;
    skip         = pending.skip;
    pending      = rec;
  endtask

  function automatic data_words_t random_words();
    data_words_t words;
    for (int l = 0; l < NUM_DATA_LANES; l++) words[l] = $urandom();
    return words;
  endfunction

  function automatic sym_t random_symbol();
    return sym_t'($urandom_range(255, 1));
  endfunction

  // A coded cycle with every lane valid and no error. At half width lanes 8
  // to 15 carry random words and random valid flags, which the code ignores.
  function automatic record_t clean_record(input logic half_mode);
    record_t rec;
    rec.half         = half_mode;
    rec.code         = 1'b1;
    rec.word         = random_words();
    rec.pass         = $urandom();
    rec.err_word     = '0;
    rec.err_parity   = '0;
    rec.valid        = half_mode ? {8'($urandom()), 8'hFF} : '1;
    rec.marker       = NUM_DATA_LANES'($urandom());
    rec.parity_valid = 1'b1;
    rec.skip         = 1'b0;
    return rec;
  endfunction

  task automatic inject(inout record_t rec, input int codeword, input int position,
                        input sym_t value);
    int lane;
    int index;
    lane  = m_lane(position);
    index = m_byte(position, codeword);
    if (lane == PARITY) rec.err_parity[8*index+:8] = rec.err_parity[8*index+:8] ^ value;
    else rec.err_word[lane][8*index+:8] = rec.err_word[lane][8*index+:8] ^ value;
  endtask

  // Errors on lanes 8 to 15, outside the shortened codewords
  task automatic outside_noise(inout record_t rec);
    int lane;
    lane = $urandom_range(NUM_DATA_LANES - 1, NUM_HALF_LANES);
    rec.err_word[lane] = rec.err_word[lane] | (word_t'(1) << $urandom_range(31));
  endtask

  task automatic drain();
    repeat (4) send(clean_record(half));
  endtask

  // Every position and every nonzero value in codeword 0, in codeword 1,
  // and in both at once
  task automatic run_single(input logic half_mode);
    int n;
    n = m_length(half_mode);
    for (int target = 0; target < 3; target++) begin
      for (int position = 0; position < n; position++) begin
        for (int value = 1; value < 256; value++) begin
          record_t rec;
          rec = clean_record(half_mode);
          if (target != 1) inject(rec, 0, position, sym_t'(value));
          if (target == 1) inject(rec, 1, position, sym_t'(value));
          if (target == 2) inject(rec, 1, (position + value) % n, sym_t'(value) ^ 8'h5A | 8'h01);
          if (half_mode && value % 3 == 0) outside_noise(rec);
          send(rec);
        end
      end
    end
    drain();
  endtask

  // Every pair of positions in each codeword with equal and with random
  // values, then every pair of values at one pair of positions
  task automatic run_double(input logic half_mode, input int per_pair);
    int n;
    int first;
    int second;
    int codeword;
    n = m_length(half_mode);
    for (int w = 0; w < WORDS; w++) begin
      for (int i = 0; i < n; i++) begin
        for (int j = i + 1; j < n; j++) begin
          for (int r = 0; r < per_pair; r++) begin
            record_t rec;
            sym_t    value;
            rec   = clean_record(half_mode);
            value = random_symbol();
            inject(rec, w, i, value);
            inject(rec, w, j, (r == 0) ? value : random_symbol());
            if (r % 2 == 1) inject(rec, 1 - w, $urandom_range(n - 1), random_symbol());
            send(rec);
          end
        end
      end
    end
    first    = $urandom_range(n - 2);
    second   = $urandom_range(n - 1, first + 1);
    codeword = $urandom_range(1);
    $display("all value pairs at positions %0d and %0d of codeword %0d", first, second, codeword);
    for (int a = 1; a < 256; a++) begin
      for (int b = 1; b < 256; b++) begin
        record_t rec;
        rec = clean_record(half_mode);
        inject(rec, codeword, first, sym_t'(a));
        inject(rec, codeword, second, sym_t'(b));
        send(rec);
      end
    end
    drain();
  endtask

  // Bursts of 1 to 16 bits at every offset of every lane of the map. A burst
  // of up to 9 bits touches each codeword at most once.
  task automatic run_bursts(input logic half_mode);
    int lanes[$];
    for (int l = 0; l < (half_mode ? NUM_HALF_LANES : NUM_DATA_LANES); l++) lanes.push_back(l);
    lanes.push_back(PARITY);
    foreach (lanes[k]) begin
      for (int offset = 0; offset < WORD_W; offset++) begin
        for (int length = 1; length <= 16 && offset + length <= WORD_W; length++) begin
          record_t rec;
          word_t   burst;
          burst = word_t'($urandom()) | 32'h1 | (32'h1 << (length - 1));
          if (length < WORD_W) burst = burst & ((word_t'(1) << length) - 1);
          burst = burst << offset;
          rec   = clean_record(half_mode);
          if (lanes[k] == PARITY) rec.err_parity = burst;
          else rec.err_word[lanes[k]] = burst;
          if (length <= 9) begin
            stat_bursts++;
            for (int w = 0; w < WORDS; w++) begin
              if (burst[8*w+:8] != '0 && burst[8*(w+2)+:8] != '0) begin
                fail($sformatf("burst %h touches codeword %0d twice", burst, w));
              end
            end
          end
          send(rec);
        end
      end
    end
    drain();
  endtask

  // Invalid words, uncoded cycles and bypassed cycles, each with one error
  // per codeword, which must pass unchanged. A lane outside the map at half
  // width does not count.
  task automatic run_invalid();
    for (int round = 0; round < 40; round++) begin
      logic half_mode;
      half_mode = round % 2;
      for (int mode = 0; mode < NUM_DATA_LANES + 4; mode++) begin
        record_t rec;
        rec = clean_record(half_mode);
        inject(rec, 0, $urandom_range(m_length(half_mode) - 1), random_symbol());
        inject(rec, 1, $urandom_range(m_length(half_mode) - 1), random_symbol());
        if (mode < NUM_DATA_LANES) rec.valid[mode] = 1'b0;
        else if (mode == NUM_DATA_LANES) rec.parity_valid = 1'b0;
        else if (mode == NUM_DATA_LANES + 1) rec.code = 1'b0;
        else if (mode == NUM_DATA_LANES + 2) rec.skip = 1'b1;
        else rec.valid = '0;
        send(rec);
      end
    end
    drain();
  endtask

  task automatic run_clean(input int unsigned count);
    for (int unsigned c = 0; c < count; c++) begin
      record_t rec;
      rec = clean_record((c / 64) % 2);
      if (c % 97 == 0) rec.word = '0;
      if (c % 89 == 0) rec.word = '1;
      if ($urandom_range(9) == 0) rec.code = 1'b0;
      send(rec);
    end
    drain();
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(2)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Random widths, errors of 0 to 3 symbols per codeword anywhere in the
  // cycle, invalid and uncoded cycles, and resets under traffic
  task automatic run_random(input int unsigned count, input int unsigned error_pct);
    logic        half_mode;
    int unsigned next_width;
    half_mode  = 1'b0;
    next_width = 0;
    for (int unsigned c = 0; c < count; c++) begin
      record_t rec;
      if (c == next_width) begin
        half_mode  = $urandom_range(1);
        next_width = c + $urandom_range(400, 20);
      end
      rec = clean_record(half_mode);
      for (int w = 0; w < WORDS; w++) begin
        if ($urandom_range(99) < error_pct) begin
          int symbols;
          symbols = $urandom_range(3, 1);
          for (int s = 0; s < symbols; s++) begin
            int position;
            position = $urandom_range(FULL_N - 1);
            inject(rec, w, position, random_symbol());
          end
        end
      end
      if ($urandom_range(99) == 0) rec.valid[$urandom_range(NUM_DATA_LANES-1)] = 1'b0;
      if ($urandom_range(99) == 0) rec.parity_valid = 1'b0;
      if ($urandom_range(49) == 0) rec.code = 1'b0;
      if ($urandom_range(99) == 0) rec.skip = 1'b1;
      send(rec);
      if ($urandom_range(4999) == 0) pulse_reset();
    end
    drain();
  endtask

  // Check symbols of the examples in the specification
  typedef struct {
    int   kind;
    logic half;
    sym_t c0;
    sym_t c1;
  } example_t;

  task automatic check_examples();
    example_t examples[6];
    examples = '{
        '{0, 1'b0, 8'h02, 8'h03},
        '{1, 1'b0, 8'h20, 8'h00},
        '{1, 1'b1, 8'h61, 8'h71},
        '{2, 1'b0, 8'hBF, 8'hBF},
        '{2, 1'b1, 8'h98, 8'h98},
        '{3, 1'b0, 8'hE8, 8'hE9}
    };
    foreach (examples[e]) begin
      data_words_t lanes;
      word_t       parity;
      word_t       unused;
      int          n;
      lanes  = '0;
      unused = '0;
      n      = m_length(examples[e].half);
      for (int w = 0; w < WORDS; w++) begin
        for (int k = 0; k < n - 2; k++) begin
          sym_t value;
          case (examples[e].kind)
            0: value = (k == 0) ? 8'h01 : 8'h00;
            1: value = sym_t'(k + 1);
            2: value = 8'hFF;
            default: value = (k == n - 3) ? 8'h01 : 8'h00;
          endcase
          m_put(lanes, unused, w, k + 2, value);
        end
      end
      parity = m_encode(lanes, examples[e].half);
      for (int w = 0; w < WORDS; w++) begin
        checks++;
        if (m_get(
                lanes, parity, w, 0
            ) != examples[e].c0 || m_get(
                lanes, parity, w, 1
            ) != examples[e].c1) begin
          fail($sformatf(
               "example %0d, codeword %0d: check symbols %h %h",
               e,
               w,
               m_get(
                   lanes, parity, w, 0
               ),
               m_get(
                   lanes, parity, w, 1
               )
               ));
        end
      end
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  string       scenario = "random";
  int unsigned cycles = 20000;
  int unsigned error_pct = 30;
  int unsigned per_pair = 8;
  logic        half_arg;

  task automatic expect_min(input string what, input int unsigned seen, input int unsigned least);
    checks++;
    $display("%s: %0d", what, seen);
    if (seen < least) fail($sformatf("%s: %0d, expected at least %0d", what, seen, least));
  endtask

  initial begin
    half_arg = $test$plusargs("half");
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("error_pct=%d", error_pct));
    void'($value$plusargs("per_pair=%d", per_pair));
    rst_n                    = 1'b0;
    checking                 = 1'b0;
    checks                   = 0;
    errors                   = 0;
    cycle                    = 0;
    stat_clean               = 0;
    stat_single              = 0;
    stat_double_s0_zero      = 0;
    stat_double_failed       = 0;
    stat_double_miscorrected = 0;
    stat_multi_failed        = 0;
    stat_multi_miscorrected  = 0;
    stat_multi_undetected    = 0;
    stat_parity_fixed        = 0;
    stat_uncoded             = 0;
    stat_invalid             = 0;
    stat_outside_noise       = 0;
    stat_bursts              = 0;
    pending                  = clean_record(1'b0);
    half                     = 1'b0;
    code                     = 1'b0;
    word                     = random_words();
    pass                     = '0;
    err_word                 = '0;
    err_parity               = '0;
    valid                    = '1;
    marker                   = '0;
    parity_valid             = 1'b1;
    skip                     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    checking = 1'b1;

    check_examples();

    case (scenario)
      "single": begin
        run_single(half_arg);
        expect_min("single errors corrected", stat_single, 4 * m_length(half_arg) * 255);
        expect_min("check symbols corrected", stat_parity_fixed, 4 * 2 * 255);
        if (half_arg) expect_min("cycles with outside noise", stat_outside_noise, 1000);
      end
      "double": begin
        run_double(half_arg, per_pair);
        expect_min("double, s0 zero", stat_double_s0_zero, 255);
        expect_min("double, uncorrectable", stat_double_failed, 100);
        expect_min("double, miscorrected", stat_double_miscorrected, 100);
      end
      "burst": begin
        run_bursts(half_arg);
        expect_min("bursts of up to 9 bits", stat_bursts, 1000);
        expect_min("single errors corrected", stat_single, stat_bursts);
        expect_min("double, uncorrectable", stat_double_failed + stat_double_s0_zero, 1);
      end
      "invalid": begin
        run_invalid();
        expect_min("invalid cycles passed", stat_invalid, 20 * 18 + 20 * 10);
        expect_min("uncoded cycles passed", stat_uncoded, 80);
        expect_min("single errors corrected", stat_single, 20 * 8 * 2);
      end
      "clean": begin
        run_clean(cycles);
        expect_min("clean codewords", stat_clean, cycles);
      end
      default: begin
        run_random(cycles, error_pct);
        expect_min("clean codewords", stat_clean, cycles / 4);
        expect_min("single errors corrected", stat_single, cycles * error_pct / 400);
        expect_min("double, miscorrected", stat_double_miscorrected, 1);
        expect_min("many, uncorrectable", stat_multi_failed, 1);
        $display("many, taken as clean: %0d", stat_multi_undetected);
        expect_min("invalid cycles passed", stat_invalid, 1);
        expect_min("uncoded cycles passed", stat_uncoded, 1);
      end
    endcase

    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
