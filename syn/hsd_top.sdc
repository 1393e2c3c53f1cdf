# ============================================================================
# hsd_top.sdc : timing constraints of the adapter
# ============================================================================

# Times in picoseconds (ASAP7 libraries)
set clk_period    2500
set io_max_delay  1000
set io_min_delay  50

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty -setup 100 [get_clocks clk]

# Jitter does not apply to hold, which compares one edge with itself, so the
# hold margin covers skew between blocks alone.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Ports by name, so that the file also serves each unit as a top. The lists
# are built in a loop because not every timer has remove_from_collection.
set async_inputs {}
set sync_inputs  {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name in {i_sb_clk i_sb_data}} {
    lappend async_inputs $port
  } elseif {$name ne "i_clk"} {
    lappend sync_inputs $port
  }
}

# Synchronous ports, reset included. Reset comes from a register of the
# same clock outside the block.
set_input_delay  -max $io_max_delay -clock clk $sync_inputs
set_input_delay  -min $io_min_delay -clock clk $sync_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]

# The sideband inputs from the partner die are asynchronous and enter only
# through two-flop synchronizers.
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
