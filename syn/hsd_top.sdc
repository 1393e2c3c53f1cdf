# ============================================================================
# hsd_top.sdc : timing constraints of the adapter
# ============================================================================

# Times in picoseconds (ASAP7 libraries)
set clk_period    2500
set io_max_delay  1000
set io_min_delay  50

create_clock -name clk -period $clk_period [get_ports i_clk]

# The registers that drive and receive the ports of a unit sit in its
# neighbours, on the same clock tree as the unit itself. Port delays are
# therefore given against a virtual clock, whose latency the router sets to
# the earliest clock arrival at the unit's own registers once the tree is
# built. Timed against the ideal edge instead, the launching register would
# be taken to switch one tree delay (about 138 ps at the fast corner) before
# the capturing one, and an input that goes straight to a flop would fail
# hold by that much although the two registers are clocked alike.
create_clock -name clk_io -period $clk_period

set_clock_uncertainty -setup 100 [get_clocks {clk clk_io}]

# Jitter does not apply to hold, which compares one edge with itself, so the
# hold margin covers skew between blocks alone.
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# Ports by name, so that the file also serves each unit as a top. The lists
# are built in a loop because not every timer has remove_from_collection.
set async_inputs {}
set data_inputs  {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name eq "i_clk"} {
    continue
  }
  lappend data_inputs $port
  if {$name in {i_sb_clk i_sb_data}} {
    lappend async_inputs $port
  }
}

# Every port but the clock, reset included. Reset comes from a register of
# the same clock outside the block.
set_input_delay  -max $io_max_delay -clock clk_io $data_inputs
set_input_delay  -min $io_min_delay -clock clk_io $data_inputs
set_output_delay -max $io_max_delay -clock clk_io [all_outputs]
set_output_delay -min $io_min_delay -clock clk_io [all_outputs]

# The sideband inputs from the partner die are asynchronous and enter only
# through two-flop synchronizers. They keep their delays so that no port is
# left without one, and are not timed.
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
