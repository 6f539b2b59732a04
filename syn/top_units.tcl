# ============================================================================
# top_units.tcl : unit names of the top-level logic for timing.tcl
# ============================================================================

# carved module instance and the unit it belongs to
set unit_rules {
  {u_req_in$}    {request ingress}
  {u_rsp_in$}    {response ingress}
  {u_dma_in$}    {DMA ingress}
  {u_dma_port$}  {DMA port}
  {u_xbar$}      {crossbar}
  {u_fanout$}    {forward fanout}
  {u_fwd_out$}   {forward egress}
  {u_rsp_out$}   {response egress}
  {u_dma_out$}   {DMA egress}
  {u_regs$}      {registers}
  {u_err_agg$}   {error aggregation}
  {_queue$}      {slice boundary queues}
  {^u_outbound$} {outbound}
}

proc unit_of_inst {inst} {
  foreach {pattern unit} $::unit_rules {
    if {[regexp $pattern $inst]} {
      return $unit
    }
  }
  return $inst
}

# Cells of a carved unit are named <instance>/<cell>. Cells of eyd_llc
# itself have no slash.
proc cell_unit {name} {
  if {[regexp {^([^/]+)/} $name -> inst]} {
    return [unit_of_inst $inst]
  }
  return "top glue"
}

# A path is charged to the unit of the register that ends it or, when it
# ends at a port, to the unit that starts it.
proc path_stage {start end} {
  foreach pin [list $end $start] {
    switch [regexp -all {/} $pin] {
      0       { continue }
      1       { return "top glue" }
      default { return [cell_unit $pin] }
    }
  }
  return "port to port"
}
