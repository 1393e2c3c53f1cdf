// ============================================================================
// hsd_tb_lfsr_pkg.sv : reference lane LFSR for testbenches
// ============================================================================

package hsd_tb_lfsr_pkg;
  import hsd_pkg::lfsr_t;
  import hsd_pkg::word_t;

  // Written from the polynomial x^23 + x^18 + 1, not from the design
  function automatic lfsr_t ref_seed(int unsigned lane);
    return {5'(lane), 18'h2_D4B1};
  endfunction

  // Next word of a lane
  function automatic word_t ref_word(lfsr_t state);
    word_t w;
    lfsr_t st;
    st = state;
    for (int i = 0; i < 32; i++) begin
      w[i] = st[22] ^ st[17];
      st   = {st[21:0], w[i]};
    end
    return w;
  endfunction

  // State 32 bits later
  function automatic lfsr_t ref_advance(lfsr_t state);
    lfsr_t st;
    st = state;
    for (int i = 0; i < 32; i++) st = {st[21:0], st[22] ^ st[17]};
    return st;
  endfunction

endpackage
