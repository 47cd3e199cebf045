# =============================================================================
# elab.ys : elaboration check for latches, loops and net drivers
# =============================================================================

# Whole design at the default configuration, simulation models of the arrays
read_slang -f rtl/stv.f --top stv_top --ignore-assertions
hierarchy -check -top stv_top
proc

# No latch anywhere
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

# Undriven and multiply driven nets and combinational loops
flatten
opt_clean
check -assert
