source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset tree is not buffered until placement, so only data pins are timed here and the
# recovery and removal checks are left to the placed design.
set sta_recovery_removal_checks_enabled 0

# HOLD REPAIR
# The flow repairs hold once the clock tree is built. This netlist is repaired the same way, with
# the ideal clock and its uncertainty, so that the hold check below judges the buffers a layout
# adds rather than paths that no layout leaves as they are.
set block [ord::get_db_block]
set instances_before [llength [$block getInsts]]
repair_timing -hold
set hold_buffers [expr {[llength [$block getInsts]] - $instances_before}]
set stream [open $::env(REPORTS_DIR)/synth_hold_repair.rpt w]
puts $stream "hold buffers inserted $hold_buffers"
close $stream

# UNIT PATH GROUPS
foreach {instance name} {
  u_enqueue enqueue u_buffer_mgr buffer_mgr u_gate_engine gate_engine u_shaper_bank shaper
  u_tx_select selection u_preempt_ctrl preempt_ctrl u_regfile regfile
} {
  group_path -name $name -to [get_cells $instance/*]
}
group_path -name outputs -to [all_outputs]

proc write_timing {file_name scene min_max} {
  set file_path $::env(REPORTS_DIR)/$file_name
  set ends [find_timing_paths -scenes $scene -path_delay $min_max -group_path_count 1000000 \
    -endpoint_path_count 1 -sort_by_slack]
  if { [llength $ends] == 0 } {
    error "no timed path at $scene"
  }

  # EVERY ENDPOINT
  set stream [open $file_path w]
  puts $stream "scene $scene $min_max"
  foreach path_end $ends {
    puts $stream "endpoint [sta::format_time [$path_end slack] 2] [get_full_name [$path_end pin]]"
  }
  close $stream

  # WORST PATHS PER GROUP
  report_checks -scenes $scene -path_delay $min_max -group_path_count 3 \
    -endpoint_path_count 1 -format full -fields {fanout} >> $file_path
}

# BOTH CHECKS AT BOTH CORNERS
write_timing synth_setup_wc.rpt WC max
write_timing synth_setup_bc.rpt BC max
write_timing synth_hold_wc.rpt WC min
write_timing synth_hold_bc.rpt BC min

# CONSTRAINT CHECK
check_setup -verbose > $::env(REPORTS_DIR)/synth_check_setup.rpt
