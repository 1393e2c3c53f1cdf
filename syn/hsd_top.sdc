# ============================================================================
# hsd_top.sdc : timing constraints of the adapter and its units
# ============================================================================

# Times in picoseconds, capacitance in femtofarads (ASAP7 libraries)
set clk_period    2500
set setup_margin  100
set hold_margin   20

# Every layout top and whole-design synthesis read this file. The flow names
# the top in DESIGN_NAME.
if {![info exists ::env(DESIGN_NAME)]} {
  error "DESIGN_NAME must name the top that these constraints serve"
}
set unit $::env(DESIGN_NAME)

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

set_clock_uncertainty -setup $setup_margin [get_clocks {clk clk_io}]

# Jitter does not apply to hold, which compares one edge with itself, so the
# hold margin covers skew between blocks alone.
set_clock_uncertainty -hold $hold_margin [get_clocks {clk clk_io}]

# ============================================================================
# Port budgets
# ============================================================================
# A register-to-register path between two units is split at the boundary:
# the output delay of the launching unit and the input delay of the
# capturing unit must add up to at least the period less the setup margin
# (2400 ps), and the minimum delays to at most the hold margin. The fabric
# and PHY ports of hsd_top keep the block's own budget, and so do the unit
# ports that reach nothing but them (block in the table below).
set block_max     1000
set block_min     50
set unit_max      1200
set unit_min_in   30
set unit_min_out  -10

# A unit input can carry a combinational path to one of its outputs (listed
# in unit_port_paths.txt), so that one cycle is shared by the units along
# the path. Such an input gets 800 ps and its driver 1600 ps, the output of
# the path gets 800 ps and its receivers 1600 ps, so each unit along the
# chain has 800 ps of its own. A path that starts or ends at a fabric port
# has 600 ps in its unit. Unlisted ports keep unit_max. Patterns match as
# string match does, and each entry must match a port of its unit.

# A change of the wiring between units must keep every connection within
# the table, which was checked against the wiring of hsd_top, hsd_axi and
# hsd_msg when it was written.

# The file may be read inside a procedure of the timer, so the procedures
# below reach its variables by upvar.
set budgets {}
proc port_budget {name direction delay patterns} {
  upvar 1 unit unit budgets budgets
  if {$name eq $unit} {
    lappend budgets [list $direction $delay $patterns]
  }
}

# ----------------------------------------------------------------------------
# Fabric and PHY ports of the units
# ----------------------------------------------------------------------------
port_budget hsd_align        input  block {i_rx_word i_rx_valid i_mon_word i_test_enable}
port_budget hsd_dll_ctl_lane input  block {i_rx_word i_rx_valid i_mon_word}
port_budget hsd_dll_ctl_move input  block {i_rx_word i_rx_valid i_mon_word}
port_budget hsd_lane_map     output block {o_phy_tx_word}
port_budget hsd_ltsm         input  block {i_phy_clk_good i_phy_rx_valid}
port_budget hsd_pm           input  block {i_phy_rx_elec_idle}
port_budget hsd_pm           output block {o_phy_rx_low_power}
port_budget hsd_tx           input  block {i_test_enable}
port_budget hsd_sb           input  block {i_sb_clk i_sb_data}
port_budget hsd_sb           output block {o_sb_clk o_sb_data}
port_budget hsd_csr          input  block {i_apb_* i_clk_good}
port_budget hsd_csr          output block {o_apb_* o_irq}
port_budget hsd_axi_sub_wr   input  block {i_aw[a-z]* i_wdata i_wstrb i_wlast i_wvalid i_bready}
port_budget hsd_axi_sub_wr   output block {o_awready o_wready o_bid o_bresp o_bvalid}
port_budget hsd_axi_sub_rd   input  block {i_ar[a-z]* i_rready}
port_budget hsd_axi_sub_rd   output block {o_arready o_rid o_rdata o_rresp o_rlast o_rvalid}
port_budget hsd_axi_mgr      input  block {i_awready i_wready i_bid i_bresp i_bvalid i_arready
                                           i_rid i_rdata i_rresp i_rlast i_rvalid}
port_budget hsd_axi_mgr      output block {o_aw[a-z]* o_ar[a-z]* o_wdata o_wstrb o_wlast o_wvalid
                                           o_bready o_rready}
port_budget hsd_msg_tx       input  block {i_msg_valid i_msg_class i_msg_data}
port_budget hsd_msg_tx       output block {o_msg_credit}
port_budget hsd_msg_stx      input  block {i_tvalid i_tdata i_tkeep i_tlast}
port_budget hsd_msg_stx      output block {o_tready}
port_budget hsd_msg_rx       input  block {i_msg_credit}
port_budget hsd_msg_rx       output block {o_msg_valid o_msg_class o_msg_data}
port_budget hsd_msg_srx      input  block {i_tready}
port_budget hsd_msg_srx      output block {o_tvalid o_tdata o_tkeep o_tlast}

# ----------------------------------------------------------------------------
# Link state and port enables into the fabric readies, queues and events
# ----------------------------------------------------------------------------
port_budget hsd_ltsm         output 1600  {o_link_up o_link_active o_link_clear}
port_budget hsd_axi_sub_wr   input  800   {i_link_up i_link_active i_link_clear}
port_budget hsd_axi_sub_rd   input  800   {i_link_up i_link_active i_link_clear}
port_budget hsd_msg_tx       input  800   {i_link_active i_link_clear i_port_en}
port_budget hsd_msg_stx      input  800   {i_link_active i_link_clear i_port_en}
port_budget hsd_msg_rx       input  800   {i_link_clear}
port_budget hsd_msg_srx      input  800   {i_link_clear}

# ----------------------------------------------------------------------------
# Discard events, queue writes and pops
# ----------------------------------------------------------------------------
port_budget hsd_axi_parse    output 1600  {o_b_count}
port_budget hsd_axi_sub_wr   input  800   {i_b_count}
port_budget hsd_axi_sub_wr   output 800   {o_evt_add}
port_budget hsd_axi_sub_rd   output 800   {o_evt}
port_budget hsd_msg_tx       output 800   {o_wr_valid}
port_budget hsd_msg_stx      output 800   {o_wr_valid}
port_budget hsd_slot_queue   input  1600  {i_wr_valid}
port_budget hsd_msg_rx       output 800   {o_pop}
port_budget hsd_msg_srx      output 800   {o_pop}

# ----------------------------------------------------------------------------
# Credit grant and the staging queue pops
# ----------------------------------------------------------------------------
# The grant path crosses four units with 600 ps each: the request of the
# egress or a message port, hsd_credit from request to o_gnt, the packer
# from grant or queue valid to pop, and the staging queue from pop to its
# registers. The slot count of a stream request is decoded from its segment
# register on the way out. o_gnt and the valids keep unit_max.
port_budget hsd_axi_egress   output 1800  {o_cred_req_valid o_cred_req_slots}
port_budget hsd_msg_tx       output 1800  {o_cred_req_valid o_cred_req_slots}
port_budget hsd_msg_stx      output 1800  {o_cred_req_valid o_cred_req_slots}
port_budget hsd_credit       input  600   {i_req_valid i_req_slots}
port_budget hsd_axi_egress   output 600   {o_*_pop}
port_budget hsd_axi_sub_wr   input  1800  {i_*_pop}
port_budget hsd_axi_sub_rd   input  1800  {i_ar_pop}
port_budget hsd_axi_mgr      input  1800  {i_*_pop}

# ----------------------------------------------------------------------------
# Flit transmitter and replay buffer
# ----------------------------------------------------------------------------
port_budget hsd_ltsm         output 1600  {o_tx_pattern}
port_budget hsd_axi_egress   output 1600  {o_egr_slots}
port_budget hsd_slot_queue   output 1600  {o_chunk_slots}
port_budget hsd_rx           output 1600  {o_nak_req}
port_budget hsd_pm           output 1600  {o_tx_idle_req}
port_budget hsd_tx           input  800   {i_pattern i_egr_slots i_nak_req i_link_active i_pm_idle_req}
port_budget hsd_tx           output 800   {o_tx_pattern o_new_beat o_nak_sent o_cred_field_taken
                                           o_hdr_sent}
port_budget hsd_lane_map     input  1600  {i_tx_pattern}
port_budget hsd_replay       input  1600  {i_new_beat}
port_budget hsd_rx           input  1600  {i_nak_sent i_hdr_sent}
port_budget hsd_credit       input  1600  {i_tx_field_taken}
port_budget hsd_csr          input  1600  {i_evt}

port_budget hsd_tx           output 1600  {o_new_flit_end o_new_flit_data}
port_budget hsd_replay       input  800   {i_new_flit_end i_new_flit_data}
port_budget hsd_replay       output 800   {o_seq}
port_budget hsd_tx           input  1600  {i_rp_seq}

# ----------------------------------------------------------------------------
# Eye-copy move commands
# ----------------------------------------------------------------------------
# The track enable reaches the move unit through a gate of hsd_dll_ctl,
# which is not laid out, so its drivers are listed here.
port_budget hsd_ltsm         output 1600  {o_dll_track_en o_dll_sweep_start}
port_budget hsd_pm           output 1600  {o_rx_idle}
port_budget hsd_csr          output 1600  {o_cfg}
port_budget hsd_dll_ctl_move output 1600  {o_commit o_to_data}
port_budget hsd_dll_ctl_move input  800   {i_track_en i_sweep_start i_min_width}
port_budget hsd_dll_ctl_move output 800   {o_cmd}
port_budget hsd_dll_ctl_lane input  1600  {i_move}

# ============================================================================
# Port delays
# ============================================================================
# Max and min delay of one port as a pair. hsd_top itself has the block
# budget at every port.
proc port_delays {direction name} {
  upvar 1 unit unit budgets budgets block_max block_max block_min block_min \
    unit_max unit_max unit_min_in unit_min_in unit_min_out unit_min_out
  if {$unit eq "hsd_top"} {
    return [list $block_max $block_min]
  }
  set found {}
  foreach budget $budgets {
    lassign $budget budget_direction delay patterns
    if {$budget_direction ne $direction} {
      continue
    }
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        if {$found ne ""} {
          error "$unit port $name has two budgets"
        }
        set found $delay
      }
    }
  }
  set min_delay [expr {$direction eq "input" ? $unit_min_in : $unit_min_out}]
  if {$found eq "block"} {
    return [list $block_max $block_min]
  }
  if {$found ne ""} {
    return [list $found $min_delay]
  }
  return [list $unit_max $min_delay]
}

# Ports grouped by their delays, with budgets matched on the bus name. The
# lists are built in a loop because not every timer has
# remove_from_collection.
set async_inputs {}
set data_inputs  {}
set port_names   {}
set groups       [dict create]
foreach port [all_inputs] {
  set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
  if {$name eq "i_clk"} {
    continue
  }
  lappend data_inputs $port
  lappend port_names $name
  if {$name in {i_sb_clk i_sb_data}} {
    lappend async_inputs $port
  }
  dict lappend groups [list input {*}[port_delays input $name]] $port
}
foreach port [all_outputs] {
  set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
  lappend port_names $name
  dict lappend groups [list output {*}[port_delays output $name]] $port
}

# A budget that matches no port of its unit is stale
foreach budget $budgets {
  foreach pattern [lindex $budget 2] {
    if {[lsearch -glob $port_names $pattern] < 0} {
      error "budget pattern $pattern matches no port of $unit"
    }
  }
}

# Every port but the clock, reset included. Reset comes from a register of
# the same clock outside the block.
dict for {group ports} $groups {
  lassign $group direction max_delay min_delay
  if {$direction eq "input"} {
    set_input_delay  -max $max_delay -clock clk_io $ports
    set_input_delay  -min $min_delay -clock clk_io $ports
  } else {
    set_output_delay -max $max_delay -clock clk_io $ports
    set_output_delay -min $min_delay -clock clk_io $ports
  }
}

# ============================================================================
# Port load and slew
# ============================================================================
# An output drives two input pins of about 0.5 fF and some 20 um of wire at
# 0.17 fF/um. An input is driven as by a BUFx2 into that load at the slow
# corner. A driving cell would name the slow library, which the timing views
# of the fast corner cannot read.
set_load             4.5 [all_outputs]
set_input_transition 40  $data_inputs

# The sideband inputs from the partner die are asynchronous and enter only
# through two-flop synchronizers. They keep their delays so that no port is
# left without one, and are not timed.
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
