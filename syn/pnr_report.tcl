source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]
source [file join [file dirname [info script]] propagated_clock.tcl]

# PARASITICS
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

set summary [open $::env(REPORTS_DIR)/pnr_summary.txt w]
puts $summary "design $::env(DESIGN_NAME)"

# CELLS AND AREA
# Fill, tap and other physical-only cells carry no logic, so they are left out of both counts.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] ne "CORE"} {
    continue
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.1f" $area]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "nets $nets"
puts $summary "unrouted $unrouted"

# TIMING
proc check_timing {stream name scene min_max} {
  set ends [find_timing_paths -scenes $scene -path_delay $min_max -group_path_count 1000000 \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    error "no timed path at $scene"
  }
  set failing 0
  foreach path_end $ends {
    if {[$path_end slack] < 0} {
      incr failing
    }
  }
  set worst [lindex $ends 0]
  puts $stream [format "%s_worst_ps %s" $name [sta::format_time [$worst slack] 1]]
  puts $stream "${name}_failing $failing"
  puts $stream "${name}_endpoints [llength $ends]"
  puts $stream "${name}_start [get_full_name [get_property $worst startpoint]]"
  puts $stream "${name}_end [get_full_name [get_property $worst endpoint]]"
}

# After the tree is built the skew differs per corner, so both checks run at both corners.
foreach {name scene min_max} {setup_wc WC max setup_bc BC max hold_wc WC min hold_bc BC min} {
  check_timing $summary $name $scene $min_max
  report_checks -scenes $scene -path_delay $min_max -group_path_count 5 -endpoint_path_count 1 \
    -format full_clock_expanded -fields {fanout cap slew} > $::env(REPORTS_DIR)/pnr_$name.rpt
}
close $summary

# CONSTRAINT CHECK
check_setup -verbose > $::env(REPORTS_DIR)/pnr_check_setup.rpt
