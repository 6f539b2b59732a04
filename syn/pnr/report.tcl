# ============================================================================
# report.tcl : routing, DRC and WC/BC slack of a finished unit layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out [open $::env(WORK_HOME)/pnr.rpt w]
set paths_file $::env(WORK_HOME)/paths.rpt
file delete -force $paths_file

proc emit {line} {
  puts $::out $line
  puts $line
}

emit "UNIT $::env(DESIGN_NAME)"

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------

set block    [ord::get_db_block]
set dbu      [$block getDbUnitsPerMicron]
set cells    0
set macros   0
set physical 0
set std_area 0.0
set mac_area 0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set type [$master getType]
  if {[$master isBlock]} {
    incr macros
    set mac_area [expr {$mac_area + $area}]
  } elseif {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type]
            || [string match ENDCAP* $type] || [$master isFiller]} {
    incr physical
  } else {
    incr cells
    set std_area [expr {$std_area + $area}]
  }
}

set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]

emit "SIZE"
emit [format "  %-22s %12d" "standard cells" $cells]
emit [format "  %-22s %12d" "macros" $macros]
emit [format "  %-22s %12d" "physical cells" $physical]
emit [format "  %-22s %12.1f um2" "standard cell area" $std_area]
emit [format "  %-22s %12.1f um2" "macro area" $mac_area]
emit [format "  %-22s %12.1f um2" "core area" $core_area]
emit [format "  %-22s %12.1f um" "die width" [expr {double([$die dx]) / $dbu}]]
emit [format "  %-22s %12.1f um" "die height" [expr {double([$die dy]) / $dbu}]]
emit [format "  %-22s %12.1f %%" "utilization" \
  [expr {100.0 * ($std_area + $mac_area) / $core_area}]]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

set signal_nets 0
set routed      0
set unrouted    {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}

emit "ROUTING"
emit [format "  %-22s %12d" "signal nets" $signal_nets]
emit [format "  %-22s %12d" "routed nets" $routed]
emit [format "  %-22s %12d" "unrouted nets" [llength $unrouted]]
foreach name [lrange $unrouted 0 19] {
  emit "    unrouted $name"
}

# The router writes one entry per violation left after its last iteration.
# Its log gives the same count, so both are reported.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file r]
  set entries [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  emit [format "  %-22s %12d" "drc report entries" $entries]
} else {
  emit [format "  %-22s %12s" "drc report entries" "missing"]
}

set route_log $::env(LOG_DIR)/5_2_route.log
set log_count "missing"
if {[file exists $route_log]} {
  set handle [open $route_log r]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {Number of violations = (\d+)} $line -> count]} {
      set log_count $count
    }
  }
  close $handle
}
emit [format "  %-22s %12s" "drc log final" $log_count]

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------

# Extracted parasitics of the final layout, the same for both corners
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  emit "TIMING missing parasitics"
  close $out
  exit
}
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $spef
}
set_propagated_clock [all_clocks]

emit "TIMING"
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set wns [sta::worst_slack -corner $corner $flag]
    set tns [sta::total_negative_slack -corner $corner $flag]
    emit [format "  %-3s %-6s wns %12.1f ps  tns %14.1f ps" $corner $check $wns $tns]
    set delay [expr {$check eq "setup" ? "max" : "min"}]
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded \
      -fields {fanout capacitance slew} -digits 1 >> $paths_file
  }
}
emit [format "  %-22s %12d" "setup failing ends" [sta::endpoint_violation_count max]]
emit [format "  %-22s %12d" "hold failing ends" [sta::endpoint_violation_count min]]
emit [format "  %-22s %12d" "max slew violations" [sta::max_slew_violation_count]]
emit [format "  %-22s %12d" "max cap violations" [sta::max_capacitance_violation_count]]

emit "END"
close $out
