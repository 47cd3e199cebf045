# =============================================================================
# constraint.sdc : timing constraints, one clock at 425 MHz
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period        2353
set clock_port        clk_i
set setup_uncertainty 50
set hold_uncertainty  10

create_clock -name core_clock -period $clk_period [get_ports $clock_port]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clock]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clock]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# The core and the fabric launch and capture every port from flops, with 30%
# of the period in their own logic and wiring. Their flops hang off a clock
# tree like ours, so the minimum input delay is one flop clock-to-output plus
# the 150 ps insertion delay that the flow builds here. Without the latency
# term every input that reaches a flop or a macro pin needs hold buffers.
set clock_to_output  50
set tree_latency     150
set input_delay_max  [expr {0.30 * $clk_period}]
set input_delay_min  [expr {$clock_to_output + $tree_latency}]
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock core_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

set_load 2 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# At the top, rst_ni only clears the two stv_rst_sync flops, which resolve its
# release, so paths from the port are false. The synchronized reset that they
# drive is timed like any other flop output, with recovery and removal checks.
# A unit laid out on its own receives that synchronized reset on rst_ni, so
# the port keeps the input delays above and is timed.
set reset_synchronizers [get_cells -quiet -hierarchical *u_rst_sync*]
if {[llength [get_ports -quiet rst_ni]] > 0 && [llength $reset_synchronizers] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# -----------------------------------------------------------------------------
# Budgets of a unit timed alone
# -----------------------------------------------------------------------------

# A unit synthesized as its own top level sees the other units at its ports.
# Every signal sent to another unit must leave a flop or a macro through at
# most 30% of the period, so such an output gets a 70% output delay. Inputs
# keep the 30% input delay, which leaves the receiver the other 70%. Ports
# that stv_top connects straight to its own ports keep the 30% of the
# requirements. A signal with another split is listed in budgets.tcl.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "stv_top"} {
  set syn_dir $::env(STV_SYN_DIR)
  source [file join $syn_dir budgets.tcl]
  stv_apply_budgets $::env(DESIGN_NAME) [file join $syn_dir .. rtl top stv_top.sv] $clk_period
}
