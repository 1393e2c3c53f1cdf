# ============================================================================
# pnr_floorplan.tcl : laypnr hook after the floorplan is read
# ============================================================================

# Virtual clocks of the port delays follow the clock tree from here on. The
# setting is kept in the database, so later steps need no hook.
align_virtual_clocks -follow
