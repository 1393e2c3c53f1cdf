# ============================================================================
# hold_repair.tcl : second hold repair after clock tree synthesis
# ============================================================================

# Units whose data inputs feed RAM macros directly need a hold buffer on
# most input bits, more than the default budget of 20 % of the cells. They
# get a second pass with a larger budget, and the placement is legalized
# again.
if {[sta::worst_slack -min] < $::env(HOLD_SLACK_MARGIN)} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
  detailed_placement
  check_placement -verbose
}
