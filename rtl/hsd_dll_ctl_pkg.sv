// ============================================================================
// hsd_dll_ctl_pkg.sv : eye training sequencer controls
// ============================================================================

package hsd_dll_ctl_pkg;

  import hsd_pkg::*;

  // A move falls due when an edge is this close to a range end
  localparam int unsigned DUE_DISTANCE = 5;
  localparam int unsigned DISTANCE_W = $clog2(DUE_DISTANCE + 1);

  typedef logic [DISTANCE_W-1:0] distance_t;

  // A due lane this close to a range end makes the own HOLD urgent
  localparam int unsigned URGENT_DISTANCE = 3;
  typedef distance_t [NUM_PHY_LANES-1:0] phy_distance_t;

  // Cycles from a word at the PHY to the compare flags of the move unit
  localparam int unsigned MOVE_ERR_DELAY = 3;

  // Active cycles of the longest eye-copy move, one whose compare after the
  // jump fails: capture and preparation, the copy walk, edges and judgement,
  // the park, the switch, the compare, the restore and the return
  function automatic int unsigned move_cycles(
      input int unsigned track_span, input int unsigned settle_words, input int unsigned walk_words,
      input int unsigned check_words);
    int unsigned walk;
    int unsigned restore;
    walk    = 2 * (2 * track_span + 1) * (1 + settle_words + walk_words);
    restore = CODE_LATENCY + settle_words;
    return 2 + walk + 2 + (settle_words + check_words) + 1 +
        (restore + MOVE_ERR_DELAY + check_words) + restore + 1;
  endfunction

  // Mismatched words a step or compare may have
  localparam int unsigned LIMIT_W = 4;

  typedef logic [LIMIT_W-1:0] limit_t;

  typedef enum logic [2:0] {
    PH_IDLE     = 3'd0,
    PH_SWEEP    = 3'd1,
    PH_CAL      = 3'd2,
    PH_TRACK_LO = 3'd3,
    PH_TRACK_HI = 3'd4
  } phase_e;

  // Controls broadcast to every lane
  typedef struct packed {
    phase_e phase;
    logic   start;
    logic   latch;
    logic   load;
    code_t  index;
    logic   accumulate;
    logic   step_end;
    logic   finish;
    logic   settle;
    logic   apply;
    logic   due_clear;
    logic   track_stop;
    limit_t limit;
  } ctl_t;

  // Commands to the moving lane
  typedef struct packed {
    logic  mon_load;
    code_t mon_code;
    logic  flip;
    logic  restore;
    logic  commit;
    code_t copy_lo;
    code_t copy_hi;
    code_t cal_lo;
    code_t cal_hi;
  } move_cmd_t;

  // Lane values read at the start of a move
  typedef struct packed {
    code_t data_code;
    code_t mon_lo;
    code_t mon_hi;
    code_t cal_data_lo;
    code_t cal_data_hi;
    code_t cal_mon_lo;
    code_t cal_mon_hi;
  } lane_cal_t;

  typedef lane_cal_t [NUM_PHY_LANES-1:0] phy_cal_t;

endpackage
