# =============================================================================
# synth_timing.tcl : setup timing of the synthesized netlist per corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal are checked after placement only. Before the reset net
# is buffered its slew is not meaningful, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

set report_file $::env(REPORTS_DIR)/synth_timing.rpt
file delete -force $report_file

foreach corner $::env(CORNERS) {
  set worst [lindex [find_timing_paths -path_delay max -corner $corner] 0]
  set file_handle [open $report_file a]
  puts $file_handle "corner $corner worst setup slack [sta::format_time [$worst slack] 1]"
  close $file_handle
  report_checks -path_delay max -corner $corner -group_path_count 3 >> $report_file
}
