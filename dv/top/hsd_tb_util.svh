// ============================================================================
// hsd_tb_util.svh : check counters, knobs and shared functions
// ============================================================================

// ----------------------------------------------------------------------------
// Check bookkeeping
// ----------------------------------------------------------------------------
int unsigned g_checks;
int unsigned g_errors;
int unsigned g_error_limit = 50;
longint g_cycle;
longint g_deliveries;

function automatic void tb_check(input bit ok, input string what);
  if (!tb_passed(ok)) tb_report(what);
endfunction

// Checks of every cycle call these two, so that their messages are formatted
// only on a failure: if (!tb_passed(ok)) tb_report($sformatf(...));
function automatic bit tb_passed(input bit ok);
  g_checks++;
  if (!ok) g_errors++;
  return ok;
endfunction

function automatic void tb_report(input string what);
  if (g_errors <= g_error_limit) $error("cycle %0d: %s", g_cycle, what);
  if (g_errors == g_error_limit) $display("further check failures are counted but not shown");
endfunction

function automatic void delivered();
  g_deliveries++;
endfunction

function automatic void tb_note(input string what);
  $display("[%0d] %s", g_cycle, what);
endfunction

// ----------------------------------------------------------------------------
// Random values
// ----------------------------------------------------------------------------
function automatic logic [511:0] rand_beat();
  logic [511:0] value;
  for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom();
  return value;
endfunction

function automatic logic [63:0] rand_mask64();
  return {$urandom(), $urandom()};
endfunction

// Percent chance
function automatic bit chance(input int unsigned percent);
  return ($urandom_range(99, 0) < percent);
endfunction

// Bytes of a beat selected by a byte mask
function automatic logic [511:0] byte_select(input logic [511:0] data, input logic [63:0] mask);
  logic [511:0] value;
  for (int i = 0; i < 64; i++) value[8*i+:8] = mask[i] ? data[8*i+:8] : 8'h00;
  return value;
endfunction

function automatic int unsigned popcount64(input logic [63:0] mask);
  int unsigned count = 0;
  for (int i = 0; i < 64; i++) count += mask[i];
  return count;
endfunction

// Mixing step for the read data and payload patterns
function automatic logic [63:0] mix64(input logic [63:0] value);
  logic [63:0] z;
  z = value + 64'h9E37_79B9_7F4A_7C15;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

// ----------------------------------------------------------------------------
// Test knobs
// ----------------------------------------------------------------------------
class hsd_tb_cfg;
  string       test_name        = "basic";
  longint      max_cycles       = 400_000;
  int unsigned train_limit      = 60_000;
  int unsigned stall_limit      = 80_000;
  int unsigned latency_bound    = 2_000;

  // Traffic amounts per die
  int unsigned axi_count        = 40;
  int unsigned msg_count        = 200;
  int unsigned frame_count      = 40;

  // AXI shape
  int unsigned id_pool          = 16;
  int unsigned max_len          = 255;
  int unsigned write_percent    = 50;
  int unsigned error_percent    = 4;
  int unsigned w_first_percent  = 20;
  bit          full_only        = 0;
  int unsigned aw_lead_max      = 16;

  // Back-pressure, percent of cycles ready
  int unsigned bready_percent   = 70;
  int unsigned rready_percent   = 70;
  int unsigned slave_ready_pct  = 70;
  int unsigned slave_latency    = 20;
  bit          one_write_slave  = 0;
  int unsigned msg_gap_percent  = 30;
  int unsigned msg_rx_buffer    = 8;
  int unsigned msg_return_delay = 8;
  int          msg_block_class  = -1;
  int unsigned st_pause_percent = 10;
  int unsigned st_ready_pct     = 80;
  int unsigned st_max_beats     = 40;
  bit          st_full_keep     = 0;

  // Error injection
  real         flit_error_rate  = 0.0;
  int          dead_lane        = 5;
  int          second_dead_lane = -1;

  // Saturation and measurement
  bit          saturate         = 0;
  int unsigned measure_cycles   = 100_000;

  function void read_plusargs();
    int value;
    if ($value$plusargs("TEST=%s", test_name)) tb_note($sformatf("test %s", test_name));
    if ($value$plusargs("MAX_CYCLES=%d", value)) max_cycles = value;
    if ($value$plusargs("AXI_COUNT=%d", value)) axi_count = value;
    if ($value$plusargs("MSG_COUNT=%d", value)) msg_count = value;
    if ($value$plusargs("FRAME_COUNT=%d", value)) frame_count = value;
    if ($value$plusargs("MEASURE=%d", value)) measure_cycles = value;
    if ($value$plusargs("ID_POOL=%d", value)) id_pool = value;
    if ($value$plusargs("DEAD_LANE=%d", value)) dead_lane = value;
    if ($value$plusargs("SECOND_DEAD_LANE=%d", value)) second_dead_lane = value;
    if ($value$plusargs("BLOCK_CLASS=%d", value)) msg_block_class = value;
    if ($value$plusargs("FLIT_ERROR_RATE=%f", flit_error_rate)) begin
      tb_note($sformatf("flit error rate %g", flit_error_rate));
    end
  endfunction
endclass
