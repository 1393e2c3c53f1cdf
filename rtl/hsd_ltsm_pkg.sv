// ============================================================================
// hsd_ltsm_pkg.sv : training codes and report layouts
// ============================================================================

package hsd_ltsm_pkg;

  import hsd_pkg::*;

  // ==========================================================================
  // Training codes
  // ==========================================================================

  localparam int unsigned TCODE_W = 4;
  localparam int unsigned NUM_CODE = 8;
  localparam int unsigned DATA_W = SB_PAYLOAD_W - TCODE_W;

  localparam logic [TCODE_W-1:0] TC_HELLO = SB_TCODE_HELLO;
  localparam logic [TCODE_W-1:0] TC_CLOCK = 4'd1;
  localparam logic [TCODE_W-1:0] TC_PRBS = 4'd2;
  localparam logic [TCODE_W-1:0] TC_SWEEP = 4'd3;
  localparam logic [TCODE_W-1:0] TC_ALIGN = 4'd4;
  localparam logic [TCODE_W-1:0] TC_REPAIR = 4'd5;
  localparam logic [TCODE_W-1:0] TC_PARAM = 4'd6;
  localparam logic [TCODE_W-1:0] TC_RETRAIN = 4'd7;

  typedef logic [TCODE_W-1:0] tcode_t;
  typedef logic [DATA_W-1:0] report_data_t;

  // ==========================================================================
  // Report layouts
  // ==========================================================================

  localparam int unsigned SESSION_W = 8;

  // Hello report, payload bits 21:4
  typedef struct packed {
    logic [SESSION_W-1:0] echo;
    logic                 echo_valid;
    logic [SESSION_W-1:0] session;
    logic                 fresh;
  } hello_t;

  localparam int unsigned HELLO_W = $bits(hello_t);

  // Repair report, payload bits 22:4
  typedef struct packed {
    logic      fec_request;
    phy_mask_t good;
  } repair_t;

  localparam int unsigned REPAIR_W = $bits(repair_t);
  localparam int unsigned REPAIR_FEC_BIT = TCODE_W + REPAIR_W - 1;

  localparam int unsigned UNIT_SH = $clog2(POOL_UNIT);

  typedef logic [NUM_CLASSES-1:0][POOL_CODE_W-1:0] pool_codes_t;

  function automatic pool_codes_t own_pools();
    pool_codes_t codes;
    pool_vec_t   slots;
    slots = default_pools();
    for (int c = 0; c < NUM_CLASSES; c++) codes[c] = POOL_CODE_W'(slots[c] >> UNIT_SH);
    return codes;
  endfunction

  localparam pool_codes_t OWN_POOLS = own_pools();

  // Parameter report, payload bits 55:4
  typedef struct packed {
    logic        sel_enable;
    logic        rx_half;
    logic        tx_half;
    pool_codes_t pools;
  } param_t;

  localparam int unsigned PARAM_W = $bits(param_t);

  // Idle parameters of a PARAM response, payload bits 12:8
  typedef struct packed {
    pm_exit_t exit_blocks;
    logic     support;
  } pm_param_t;

  // ==========================================================================
  // Bonded fields
  // ==========================================================================

  // Lanes 18 to 35 sit just above the REPAIR fields, followed by the apart
  // flag. Modules in use take bit 6 of the pool codes of classes 3 to 6.
  localparam int unsigned BOND_LANES_LSB = REPAIR_W;
  localparam int unsigned BOND_APART_BIT = REPAIR_W + NUM_PHY_LANES;
  localparam int unsigned POOL_LOW_W = POOL_CODE_W - 1;
  localparam int unsigned MODULES_W = 2;
  localparam int unsigned TX_MODULES_CLASS = 3;
  localparam int unsigned RX_MODULES_CLASS = TX_MODULES_CLASS + MODULES_W;

  typedef logic [MODULES_W-1:0] modules_code_t;

  localparam modules_code_t MODULES_FIRST = 2'd0;
  localparam modules_code_t MODULES_SECOND = 2'd1;
  localparam modules_code_t MODULES_BOTH = 2'd2;

  function automatic modules_code_t modules_code(input logic [1:0] in_use);
    if (in_use == 2'b11) return MODULES_BOTH;
    if (in_use == 2'b10) return MODULES_SECOND;
    return MODULES_FIRST;
  endfunction

  function automatic report_data_t bonded_lanes(input phy_mask_t first, input phy_mask_t second);
    report_data_t data;
    data                                = DATA_W'(first);
    data[BOND_LANES_LSB+:NUM_PHY_LANES] = second;
    return data;
  endfunction

  function automatic pool_codes_t with_modules(input pool_codes_t pools, input modules_code_t tx,
                                               input modules_code_t rx);
    pool_codes_t codes;
    codes = pools;
    for (int b = 0; b < MODULES_W; b++) begin
      codes[TX_MODULES_CLASS+b][POOL_LOW_W] = tx[b];
      codes[RX_MODULES_CLASS+b][POOL_LOW_W] = rx[b];
    end
    return codes;
  endfunction

  function automatic modules_code_t tx_modules_of(input pool_codes_t pools);
    modules_code_t code;
    for (int b = 0; b < MODULES_W; b++) code[b] = pools[TX_MODULES_CLASS+b][POOL_LOW_W];
    return code;
  endfunction

  function automatic modules_code_t rx_modules_of(input pool_codes_t pools);
    modules_code_t code;
    for (int b = 0; b < MODULES_W; b++) code[b] = pools[RX_MODULES_CLASS+b][POOL_LOW_W];
    return code;
  endfunction

  function automatic logic pools_match(input pool_codes_t pools);
    logic match;
    match = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      match &= (pools[c][POOL_LOW_W-1:0] == OWN_POOLS[c][POOL_LOW_W-1:0]);
    end
    return match;
  endfunction

  // ==========================================================================
  // Responses
  // ==========================================================================

  localparam int unsigned RSP_STATE_W = 4;
  localparam int unsigned RSP_PM_LSB = TCODE_W + RSP_STATE_W;
  localparam int unsigned PM_PARAM_W = $bits(pm_param_t);

endpackage
