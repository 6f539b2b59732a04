# ============================================================================
# eyd_pnr.sdc : unit layout at 333 MHz, ASAP7 units (ps)
# ============================================================================

set period        3000
set input_min       50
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

# The maximum delay of every port comes from the due time of its slice net
# in syn/pnr/budgets.txt, given per port bit by budgets.py ports, so that
# the two blocks on a net share one cycle. A port without a line stops the
# run rather than go untimed.
set groups {}
set count {input 0 output 0}
set handle [open $::env(PNR_PORT_BUDGETS)]
foreach line [split [read $handle] "\n"] {
  if {[llength $line] == 0} {
    continue
  }
  lassign $line direction delay port
  dict lappend groups [list $direction $delay] $port
  dict incr count $direction
}
close $handle

dict for {group names} $groups {
  lassign $group direction delay
  set ports [get_ports $names]
  if {[llength $ports] != [llength $names]} {
    error "eyd_pnr.sdc: [expr {[llength $names] - [llength $ports]}] budget ports not in the block"
  }
  if {$direction eq "input"} {
    set_input_delay -max $delay -clock clk -reference_pin $reference $ports
  } else {
    set_output_delay -max $delay -clock clk -reference_pin $reference $ports
  }
}

set data_inputs [all_inputs -no_clocks]
if {[dict get $count input] != [llength $data_inputs]
    || [dict get $count output] != [llength [all_outputs]]} {
  error "eyd_pnr.sdc: port budgets for [dict get $count input] inputs and [dict get $count output]\
    outputs, block has [llength $data_inputs] and [llength [all_outputs]]"
}

set_input_delay  -min $input_min  -clock clk -reference_pin $reference $data_inputs
set_output_delay -min $output_min -clock clk -reference_pin $reference [all_outputs]
