# ============================================================================
# synth.tcl : gatesyn synthesis and timing of one top
# ============================================================================

# Arguments: TOP FILE_LIST SDC OUT_DIR, and settings in SYNTH_* variables
lassign $argv top file_list sdc out_dir
file mkdir $out_dir

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# File list
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle

# Libraries
set_thread_count [env_or SYNTH_THREADS 4]
foreach lib [env_or SYNTH_LIBS ""] {
  read_liberty $lib
}
if {[env_or SYNTH_DONT_USE ""] ne ""} {
  set_dont_use [env_or SYNTH_DONT_USE ""]
}

# Design
set rtl_options [list -top $top]
foreach box [env_or SYNTH_BLACKBOXES ""] {
  lappend rtl_options -blackbox $box
}
foreach define [env_or SYNTH_DEFINES ""] {
  lappend rtl_options -define $define
}
foreach parameter [env_or SYNTH_PARAMS ""] {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources
if {[env_or SYNTH_KEEP ""] ne ""} {
  set_keep_hierarchy {*}[env_or SYNTH_KEEP ""]
}
set_design_rules -same_polarity
if {[env_or SYNTH_RESET ""] ne ""} {
  set_reset_inputs [env_or SYNTH_RESET ""]
}
link_design $top

# The constraints take their port budgets from the top that the flow names
set ::env(DESIGN_NAME) $top
read_sdc $sdc

# Reference for the equivalence check, and the stages that guide it
set synth_options [list -effort [env_or SYNTH_EFFORT medium] -removed $out_dir/$top.removed.rpt]
if {[env_or SYNTH_REFERENCE 0]} {
  file mkdir $out_dir/ref
  write_reference -findings $out_dir/ref/$top.findings $out_dir/ref/$top.ref.v
  lappend synth_options -stages $out_dir/stages
}

# Macros named in SYNTH_KEEP_MACROS stay even where nothing reads them, so
# that the netlist holds every macro of the reference.
foreach pattern [env_or SYNTH_KEEP_MACROS ""] {
  set kept [get_cells -hierarchical -quiet -filter "ref_name =~ $pattern"]
  if {[llength $kept] > 0} {
    set_dont_touch $kept
  }
}

# Build
synthesize {*}$synth_options
write_netlist $out_dir/$top.v

# Reports
set paths [env_or SYNTH_PATHS 200]
report_design_area                           > $out_dir/$top.area.rpt
report_results                               > $out_dir/$top.results.rpt
report_cell_usage                            > $out_dir/$top.cells.rpt
report_checks -path_count $paths             > $out_dir/$top.timing.rpt
report_checks -path_count 1000000 -format end > $out_dir/$top.endpoints.rpt
report_checks -from [all_registers] -path_count 1000000 -format end \
  > $out_dir/$top.endpoints_from_registers.rpt
report_wns                                   > $out_dir/$top.wns.rpt
report_tns                                  >> $out_dir/$top.wns.rpt

# Endpoints of one unit in slack order: worst slack, failing count, pins
proc unit_endpoints {file inst count} {
  set handle [open $file]
  set lines [split [read $handle] "\n"]
  close $handle
  set worst ""
  set failing 0
  set pins {}
  foreach line $lines {
    if {![regexp {^Endpoint (\S+), slack ([-0-9.e]+)} $line -> pin slack]} {
      continue
    }
    if {![string match "$inst/*" $pin]} {
      continue
    }
    if {$worst eq ""} {
      set worst $slack
    }
    if {$slack < 0} {
      incr failing
    }
    if {[llength $pins] < $count} {
      lappend pins $pin
    }
  }
  return [list $worst $failing $pins]
}

# Worst paths of each unit, from any start and from registers alone
set summary [open $out_dir/$top.units.rpt w]
puts $summary [format "%-12s %12s %12s %9s" unit worst from_regs failing]
foreach inst [env_or SYNTH_GROUPS ""] {
  lassign [unit_endpoints $out_dir/$top.endpoints.rpt $inst $paths] worst failing pins
  lassign [unit_endpoints $out_dir/$top.endpoints_from_registers.rpt $inst 0] reg_worst
  puts $summary [format "%-12s %12s %12s %9d" $inst $worst $reg_worst $failing]
  if {[llength $pins] > 0} {
    report_checks -to [get_pins $pins] -path_count $paths > $out_dir/$top.$inst.timing.rpt
  }
}
close $summary

# Reset copies: registers each one reaches through its buffer tree, and the
# worst slack of the paths it starts
set reset_cells [env_or SYNTH_RESET_CELLS ""]
if {$reset_cells ne ""} {
  set copies [get_cells -hierarchical $reset_cells]
  if {[llength $copies] == 0} {
    puts "no register matches $reset_cells"
    exit 1
  }
  set handle [open $out_dir/$top.reset.rpt w]
  puts $handle [format "%-40s %10s %10s" register endpoints slack]
  foreach cell $copies {
    set pin [lindex [get_pins -of_objects $cell -filter "direction == output"] 0]
    set reached [llength [get_fanout -from $pin -endpoints_only]]
    puts $handle [format "%-40s %10d %10.1f" [get_full_name $cell] $reached \
      [get_property $pin slack_max]]
  }
  close $handle
}

# Combinational paths from input ports to output ports, by bus, compared
# with the allowed list: one "input output" pair of bus names a line, or
# "top input output" for a path allowed in that top alone
proc bus_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" name
  return $name
}

set port_paths_ok 1
set allowed_file [env_or SYNTH_PORT_PATHS ""]
if {$allowed_file ne ""} {
  set allowed {}
  set handle [open $allowed_file]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line]} {
      continue
    }
    if {[llength $line] == 3} {
      if {[lindex $line 0] ne $top} {
        continue
      }
      set line [lrange $line 1 end]
    }
    lappend allowed "[lindex $line 0] [lindex $line 1]"
  }
  close $handle

  set buses [dict create]
  foreach port [all_inputs -no_clocks] {
    dict lappend buses [bus_name $port] $port
  }
  set handle [open $out_dir/$top.port_paths.rpt w]
  set found 0
  dict for {bus ports} $buses {
    set outputs {}
    foreach endpoint [get_fanout -from $ports -endpoints_only] {
      if {[get_property $endpoint is_port]} {
        set name [bus_name $endpoint]
        if {$name ni $outputs} {
          lappend outputs $name
        }
      }
    }
    foreach output [lsort $outputs] {
      incr found
      if {"$bus $output" in $allowed} {
        puts $handle "$bus $output allowed"
      } else {
        puts $handle "$bus $output NOT ALLOWED"
        puts "combinational path from $bus to $output is not in $allowed_file"
        set port_paths_ok 0
      }
    }
  }
  puts $handle "$found input to output paths, [dict size $buses] input buses checked"
  close $handle
}

# Fail on a top past the cell limit of one layout run
set cells [llength [get_cells -hierarchical *]]
if {[env_or SYNTH_MAX_CELLS 0] > 0 && $cells > [env_or SYNTH_MAX_CELLS 0]} {
  puts "$top has $cells cells, over the limit of [env_or SYNTH_MAX_CELLS 0]"
  exit 1
}

# Fail on negative setup slack and on a path not allowed, once every report
# is written. Layout runs turn the slack check off and judge the slack after
# repair.
set worst [worst_slack]
if {[env_or SYNTH_FAIL_ON_SLACK 1] && $worst < 0} {
  puts "setup slack of $worst ps at the slow corner"
  exit 1
}
if {!$port_paths_ok} {
  exit 1
}
