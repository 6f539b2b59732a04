# ============================================================================
# eyd_llc_top.sdc : top-level logic with the slices cut out, ASAP7 units (ps)
# ============================================================================

# ----------------------------------------------------------------------------
# Slice budgets
# ----------------------------------------------------------------------------

# The clock and the port budgets are read from the slice's own constraints,
# which sit beside this file.
set handle [open [file join [file dirname $::env(SDC_FILE)] eyd_slice.sdc]]
set slice_sdc [read $handle]
close $handle
foreach name {period input_max input_min output_max output_min} {
  if {![regexp "\nset +$name +(-?\[0-9\]+)" $slice_sdc -> $name]} {
    error "eyd_slice.sdc sets no $name"
  }
}

create_clock -name clk -period $period [get_ports clk]

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------

# Pins of the cut slices are ports named g_slice_<n>_u_slice__<pin>. The
# slice's AXI pins, clock and reset are wired straight to ports of eyd_llc
# with no top logic between, so they get no budget here.
set chip_in   {}
set chip_out  {}
set slice_in  {}
set slice_out {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {[string match g_slice_*__* $name]} {
    if {![regexp {__(m_axi_|clk$|rst_n$)} $name]} {
      lappend slice_out $port
    }
  } elseif {![string match m_axi_* $name] && $name ne "rst_n"} {
    lappend chip_in $port
  }
}
foreach port [all_outputs] {
  set name [get_name $port]
  if {[string match g_slice_*__* $name]} {
    if {![regexp {__(m_axi_|clk$|rst_n$)} $name]} {
      lappend slice_in $port
    }
  } elseif {![string match m_axi_* $name]} {
    lappend chip_out $port
  }
}

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# ports of eyd_llc as for the slice
set_input_delay  -max $input_max  -clock clk $chip_in
set_input_delay  -min $input_min  -clock clk $chip_in
set_output_delay -max $output_max -clock clk $chip_out
set_output_delay -min $output_min -clock clk $chip_out
set_input_delay  -max $input_max  -clock clk [get_ports rst_n]
set_input_delay  -min $input_min  -clock clk [get_ports rst_n]

# The slice was timed with its inputs arriving input_max after the edge, so
# top logic must reach a slice input by then, and a slice output leaves
# only output_max of the cycle to top logic.
set_output_delay -max [expr {$period - $input_max}]  -clock clk $slice_in
set_output_delay -min [expr {-$input_min}]           -clock clk $slice_in
set_input_delay  -max [expr {$period - $output_max}] -clock clk $slice_out
set_input_delay  -min [expr {-$output_min}]          -clock clk $slice_out
