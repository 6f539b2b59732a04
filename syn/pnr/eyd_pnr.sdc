# ============================================================================
# eyd_pnr.sdc : unit layout at 333 MHz, ASAP7 units (ps)
# ============================================================================

set period        3000
set input_max      600
set input_min       50
set output_max     600
set output_min     -50

create_clock -name clk -period $period [get_ports clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# The units on either side of a port hang on the same slice clock tree, so
# their registers see the clock about as late as the registers of this
# block do. The port delays are therefore measured from the clock pin of
# one flip-flop of the block (the first in name order), which is ideal
# before cts and carries its propagated insertion delay, per corner, after
# it. A fixed source latency cannot follow the corners.
set clock_pins {}
foreach pin [get_pins -of_objects [all_registers -edge_triggered -cells] -filter "is_clock==1"] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend clock_pins [get_full_name $pin]
  }
}
if {[llength $clock_pins] == 0} {
  error "eyd_pnr.sdc: no flip-flop to measure the port budgets from"
}
set reference [get_pins [lindex [lsort $clock_pins] 0]]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk -reference_pin $reference $data_inputs
set_input_delay  -min $input_min  -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference [all_outputs]
