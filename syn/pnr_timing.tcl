# =============================================================================
# pnr_timing.tcl : setup and hold of the routed layout per corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

if {[file exists $::env(RESULTS_DIR)/6_final.sdc]} {
  load_design 6_final.odb 6_final.sdc
} else {
  load_design 6_final.odb 6_1_fill.sdc
}
set_propagated_clock [all_clocks]

# Extracted parasitics of the routed nets, as the flow's final report uses
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  puts "pnr_timing: no 6_final.spef, timing with placement estimates"
  estimate_parasitics -placement
}

set report_file $::env(REPORTS_DIR)/pnr_timing.rpt
file delete -force $report_file

# -----------------------------------------------------------------------------
# Worst path per corner and check
# -----------------------------------------------------------------------------

proc pin_name {pin} {
  if {$pin eq "NULL" || $pin eq ""} {
    return "-"
  }
  return [get_full_name $pin]
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # One path comes back per path group (data and asynchronous), so the
    # worst of them is taken
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner] {
      if {$worst eq "" || [$path slack] < [$worst slack]} {
        set worst $path
      }
    }
    set file_handle [open $report_file a]
    if {$worst eq ""} {
      puts $file_handle "corner $corner $check slack none"
    } else {
      set start [lindex [[$worst path] pins] end]
      puts $file_handle [format "corner %s %s slack %s from %s to %s" $corner $check \
        [sta::format_time [$worst slack] 1] [pin_name $start] [pin_name [$worst pin]]]
    }
    close $file_handle
  }
}

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 3 >> $report_file
  report_checks -path_delay min -corner $corner -group_path_count 3 >> $report_file
}

# -----------------------------------------------------------------------------
# Routed and unrouted nets
# -----------------------------------------------------------------------------

# A signal net with two or more pins is routed when it has a wire
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
set file_handle [open $report_file a]
puts $file_handle "routed nets $routed"
puts $file_handle "unrouted nets $unrouted"
close $file_handle
