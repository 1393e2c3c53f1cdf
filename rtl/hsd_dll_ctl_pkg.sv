// ============================================================================
// hsd_dll_ctl_pkg.sv : eye training sequencer controls
// ============================================================================

package hsd_dll_ctl_pkg;

  import hsd_pkg::*;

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
  } ctl_t;

endpackage
