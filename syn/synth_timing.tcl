# =============================================================================
# synth_timing.tcl : setup timing of the synthesized netlist per corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal are checked after placement only. Before the reset net
# is buffered its slew is not meaningful, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# The synchronized reset also feeds data logic, and unbuffered it shows tens
# of nanoseconds of slew. Its paths are reported on their own line and left
# out of the data-path figure until placement buffers the net.
set reset_flops [get_cells -hierarchical -quiet *rst_sync*sync_q*]

set report_file $::env(REPORTS_DIR)/synth_timing.rpt
file delete -force $report_file

foreach corner $::env(CORNERS) {
  set file_handle [open $report_file a]
  if {[llength $reset_flops] > 0} {
    set reset_path [lindex [find_timing_paths -from $reset_flops -path_delay max -corner $corner] 0]
    if {$reset_path ne ""} {
      puts $file_handle "corner $corner reset network setup slack [sta::format_time [$reset_path slack] 1]"
    }
  }
  close $file_handle
}

if {[llength $reset_flops] > 0} {
  set_false_path -from $reset_flops
}

foreach corner $::env(CORNERS) {
  set worst [lindex [find_timing_paths -path_delay max -corner $corner] 0]
  set file_handle [open $report_file a]
  puts $file_handle "corner $corner worst setup slack [sta::format_time [$worst slack] 1]"
  close $file_handle
  report_checks -path_delay max -corner $corner -group_path_count 3 >> $report_file
}

# -----------------------------------------------------------------------------
# After buffering
# -----------------------------------------------------------------------------

# The mapped netlist drives wide write enables and selects from one gate, and
# such a net shows microseconds of slew until floorplan buffers it. The design
# is buffered here for slew, capacitance and fanout, as the floorplan step
# does, and timed again. The buffered netlist is not saved.
repair_design

foreach corner $::env(CORNERS) {
  set worst [lindex [find_timing_paths -path_delay max -corner $corner] 0]
  set file_handle [open $report_file a]
  puts $file_handle "corner $corner buffered setup slack [sta::format_time [$worst slack] 1]"
  close $file_handle
  report_checks -path_delay max -corner $corner -group_path_count 3 >> $report_file
}
