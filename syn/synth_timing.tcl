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

proc report_line {text} {
  set file_handle [open $::report_file a]
  puts $file_handle $text
  close $file_handle
}

# -----------------------------------------------------------------------------
# Mapped netlist
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  if {[llength $reset_flops] > 0} {
    set reset_path [lindex [find_timing_paths -from $reset_flops -path_delay max -corner $corner] 0]
    if {$reset_path ne ""} {
      report_line "corner $corner reset network setup slack [sta::format_time [$reset_path slack] 1]"
    }
  }
}

if {[llength $reset_flops] > 0} {
  set_false_path -from $reset_flops
}

foreach corner $::env(CORNERS) {
  set worst [lindex [find_timing_paths -path_delay max -corner $corner] 0]
  report_line "corner $corner worst setup slack [sta::format_time [$worst slack] 1]"
}

# -----------------------------------------------------------------------------
# After buffering
# -----------------------------------------------------------------------------

# The mapped netlist drives wide write enables and selects from one gate, and
# such a net shows microseconds of slew until it is buffered. Without a
# placement repair_design only resizes, so its pre-placement gain buffering is
# used here, with a fanout limit of 16, and the design is timed again. The
# reset net is left to placement. The buffered netlist is not saved.
set_max_fanout 16 [current_design]
if {[llength $reset_flops] > 0} {
  set_dont_touch [get_nets -of_objects [get_pins -of_objects $reset_flops -filter "direction == output"]]
}
repair_design -pre_placement

foreach corner $::env(CORNERS) {
  set worst [lindex [find_timing_paths -path_delay max -corner $corner] 0]
  report_line "corner $corner buffered setup slack [sta::format_time [$worst slack] 1]"
}

# Ten worst endpoints of the whole block
foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -path_delay max -corner $corner \
               -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
  set rank 0
  foreach path $paths {
    incr rank
    set slack [format %.1f [get_property $path slack]]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    report_line "corner $corner endpoint $rank slack $slack from $start to $end"
  }
}

# Worst path into each top-level instance, and into the top's own flops and
# output ports
array unset unit_pins
foreach pin [all_registers -data_pins] {
  set parts [split [get_full_name $pin] "/"]
  if {[llength $parts] > 2} {
    set unit [lindex $parts 0]
  } else {
    set unit top
  }
  lappend unit_pins($unit) $pin
}
lappend unit_pins(top) {*}[all_outputs]
foreach corner $::env(CORNERS) {
  foreach unit [lsort [array names unit_pins]] {
    set path [lindex [find_timing_paths -path_delay max -corner $corner -to $unit_pins($unit)] 0]
    if {$path eq ""} {
      continue
    }
    set slack [format %.1f [get_property $path slack]]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    report_line "corner $corner unit $unit slack $slack from $start to $end"
  }
}

# Worst path from the input ports and to the output ports, which a unit
# timed alone checks against its budgets. A path object lives only until the
# next search, so each one is reported before the next search.
foreach corner $::env(CORNERS) {
  foreach label {inputs outputs} {
    if {$label eq "inputs"} {
      set path [lindex [find_timing_paths -path_delay max -corner $corner -from [all_inputs -no_clocks]] 0]
    } else {
      set path [lindex [find_timing_paths -path_delay max -corner $corner -to [all_outputs]] 0]
    }
    if {$path eq ""} {
      continue
    }
    set slack [format %.1f [get_property $path slack]]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    report_line "corner $corner $label slack $slack from $start to $end"
  }
}

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 3 >> $report_file
}
