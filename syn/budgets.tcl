# =============================================================================
# budgets.tcl : port delays of a unit timed alone
# =============================================================================

# -----------------------------------------------------------------------------
# Splits other than 30/70
# -----------------------------------------------------------------------------

# Design, port and its external delay as a fraction of the period. An output
# of the sender and the matching input of the receiver are listed together,
# and the two fractions add up to at most one. Each split is given with its
# reason in the timing budget section of the microarchitecture document.
set stv_budget_splits {
  {stv_txs parity_error_o     0.90}
  {stv_abt txs_parity_error_i 0.10}
}

# -----------------------------------------------------------------------------
# Ports of a unit that stv_top connects to its own ports
# -----------------------------------------------------------------------------

proc stv_top_facing_ports {top_file instance} {
  set handle [open $top_file r]
  set text [read $handle]
  close $handle

  # Port names of stv_top, from its header
  set header_end [string first "\n);" $text]
  set top_ports {}
  foreach line [split [string range $text 0 $header_end] "\n"] {
    if {[regexp {^\s*(input|output)\s.*?(\w+)\s*,?\s*$} $line -> direction name]} {
      lappend top_ports $name
    }
  }

  # Connections of the instance block
  set facing {}
  set start [string first ") $instance (" $text]
  if {$start < 0} {
    return $facing
  }
  set block [string range $text $start [string first "\n  );" $text $start]]
  foreach {match port net} [regexp -all -inline {\.(\w+)\s*\(\s*(\w+)\s*\)} $block] {
    if {[lsearch -exact $top_ports $net] >= 0} {
      lappend facing $port
    }
  }
  return $facing
}

proc stv_apply_budgets {design top_file clk_period} {
  set instance [regsub {^stv_} $design u_]
  set facing [stv_top_facing_ports $top_file $instance]

  set unit_outputs {}
  foreach port [all_outputs] {
    set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
    if {[lsearch -exact $facing $name] < 0} {
      lappend unit_outputs $port
    }
  }
  if {[llength $unit_outputs] > 0} {
    set_output_delay -max [expr {0.70 * $clk_period}] -clock core_clock $unit_outputs
  }

  foreach split $::stv_budget_splits {
    lassign $split split_design port fraction
    if {$split_design ne $design} {
      continue
    }
    set pins [get_ports -quiet $port]
    if {[llength $pins] == 0} {
      set pins [get_ports -quiet "${port}\[*\]"]
    }
    if {[llength $pins] == 0} {
      error "budgets.tcl: no port $port on $design"
    }
    if {[get_property [lindex $pins 0] direction] eq "input"} {
      set_input_delay -max [expr {$fraction * $clk_period}] -clock core_clock $pins
    } else {
      set_output_delay -max [expr {$fraction * $clk_period}] -clock core_clock $pins
    }
  }
}
