# ============================================================================
# eyd_pnr.sdc : unit layout at 333 MHz, ASAP7 units (ps)
# ============================================================================

set period        3000
set input_max      600
set input_min       50
set output_max     600
set output_min     -50

# The neighbouring units sit on the same slice clock tree, so their
# registers launch and capture about one insertion delay after the clock
# leaves the root. The port budgets are therefore given against a virtual
# clock with that delay as source latency. PNR_CLOCK_LATENCY is the unit's
# largest WC insertion delay after the cts step of its first layout run
# (placement parasitics), rounded up to 10 ps, and is set per unit in
# mk/pnr.mk.
if {![info exists ::env(PNR_CLOCK_LATENCY)]} {
  error "eyd_pnr.sdc: PNR_CLOCK_LATENCY is not set"
}
set slice_latency $::env(PNR_CLOCK_LATENCY)

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

create_clock -name clk       -period $period [get_ports clk]
create_clock -name clk_slice -period $period

set_clock_latency -source $slice_latency [get_clocks clk_slice]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk_slice $data_inputs
set_input_delay  -min $input_min  -clock clk_slice $data_inputs
set_output_delay -max $output_max -clock clk_slice [all_outputs]
set_output_delay -min $output_min -clock clk_slice [all_outputs]
