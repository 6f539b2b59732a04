# ============================================================================
# timing.tcl : post-synthesis size and WC setup by stage
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(WORK_HOME)/timing.rpt
set out [open $report_file w]

proc emit {line} {
  puts $::out $line
  puts $line
}

# Another design than the slice names the unit of a cell and of a path in
# the procs of its own file (TIMING_UNITS), which replace these two.
proc cell_unit {name} {
  set unit "(no unit in name)"
  regexp {^\\?([A-Za-z0-9_]+)[./]} $name -> unit
  return $unit
}

proc path_stage {start end} {
  return [stage_of $end]
}

if {[info exists ::env(TIMING_UNITS)]} {
  source $::env(TIMING_UNITS)
}

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------

set block     [ord::get_db_block]
set dbu       [$block getDbUnitsPerMicron]
set cells     0
set macros    0
set std_area  0.0
set mac_area  0.0
array set macro_count {}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set mac_area [expr {$mac_area + $area}]
    set name [$master getName]
    if {![info exists macro_count($name)]} {
      set macro_count($name) 0
    }
    incr macro_count($name)
  } else {
    incr cells
    set std_area [expr {$std_area + $area}]
  }
}

set flops [llength [all_registers -cells]]

emit "SIZE"
emit [format "  %-22s %10d" "standard cells" $cells]
emit [format "  %-22s %10d" "registers" $flops]
emit [format "  %-22s %10.1f um2" "standard cell area" $std_area]
emit [format "  %-22s %10d" "macros" $macros]
emit [format "  %-22s %10.1f um2" "macro area" $mac_area]
foreach name [lsort [array names macro_count]] {
  emit [format "    %-20s %10d" $name $macro_count($name)]
}

# ----------------------------------------------------------------------------
# Cells per unit
# ----------------------------------------------------------------------------

# A cell whose name keeps a prefix of the flat elaboration (u_trk_file.) is
# charged to that unit. Cells that ABC created have plain names, so they
# are counted apart.
array set unit_cells {}
array set unit_macros {}
foreach inst [$block getInsts] {
  set unit [cell_unit [$inst getName]]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_macros($unit) 0
  }
  if {[[$inst getMaster] isBlock]} {
    incr unit_macros($unit)
  } else {
    incr unit_cells($unit)
  }
}

emit ""
emit "UNITS (standard cells and macros by instance name)"
foreach unit [lsort [array names unit_cells]] {
  emit [format "  %-22s %10d %6d" $unit $unit_cells($unit) $unit_macros($unit)]
}

# ----------------------------------------------------------------------------
# Stage of an endpoint
# ----------------------------------------------------------------------------

# A path is charged to the stage whose logic it runs through, which is the
# stage before the register or macro pin that ends it. An end that no name
# rule knows falls to the stage of its carved unit.
set stage_rules {
  {u_(tag|rrip)_ram\..*/(raddr_in|ren_in)}     {A}
  {u_(tag|rrip)_ram\.}                         {W}
  {u_tag_pipe\.t1_}                            {A}
  {u_tag_pipe\.t2_}                            {T1}
  {u_tag_pipe\.}                               {T2}
  {u_pipe_p\.}                                 {P}
  {u_data_array\..*(row_en|row_we|row_addr)}   {P}
  {u_data_array\..*(acc_re|pipe_now|rd_now)}   {P}
  {u_pipe_wd\.w_read}                          {P}
  {u_data_array\.|u_pipe_wd\.d2_}              {W}
  {u_pipe_wd\.|/u_out\.}                       {D2}
  {u_arb\.}                                    {A}
  {u_trk_file\.}                               {trackers}
  {u_axi_master\.}                             {AXI master}
  {u_wb_buf\.}                                 {writeback}
  {u_maint\.}                                  {maintenance}
  {u_err\.}                                    {error log}
  {^u_arb}                                     {A}
  {^u_tag_pipe}                                {T2}
  {^u_pipe_p}                                  {P}
  {^u_data_array}                              {W}
  {^u_pipe_wd|^u_out}                          {D2}
  {^u_trk_file}                                {trackers}
  {^u_axi_master}                              {AXI master}
  {^u_wb_buf}                                  {writeback}
  {^u_maint}                                   {maintenance}
  {^u_err}                                     {error log}
}

proc stage_of {name} {
  foreach {pattern stage} $::stage_rules {
    if {[regexp $pattern $name]} {
      return $stage
    }
  }
  if {[regexp {^[A-Za-z0-9_\[\]]+$} $name]} {
    return "O (port)"
  }
  return "other"
}

# ----------------------------------------------------------------------------
# Worst setup path per stage at WC
# ----------------------------------------------------------------------------

set path_ends [find_timing_paths -path_delay max -corner WC \
                 -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
if {[llength $path_ends] == 0} {
  error "no constrained setup paths at WC"
}

array set worst {}
set order {}
set failing 0
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end   [get_full_name [get_property $path_end endpoint]]
  set slack [get_property $path_end slack]
  if {$slack < 0} {
    incr failing
  }
  set stage [path_stage $start $end]
  if {![info exists worst($stage)]} {
    set worst($stage) [list $slack $start $end]
    lappend order $stage
  }
}

emit ""
emit "STAGES (setup, WC, worst path per stage, slack in ps)"
foreach stage $order {
  lassign $worst($stage) slack start end
  emit [format "  %-14s %8.1f  %s -> %s" $stage $slack $start $end]
}
emit [format "  %-14s %8d of %d" "failing ends" $failing [llength $path_ends]]

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

set wns [get_property [lindex $path_ends 0] slack]
set tns 0.0
foreach path_end $path_ends {
  set slack [get_property $path_end slack]
  if {$slack < 0} {
    set tns [expr {$tns + $slack}]
  }
}

emit ""
emit "SUMMARY"
emit [format "  %-22s %10.1f ps" "worst setup slack WC" $wns]
emit [format "  %-22s %10.1f ps" "total negative WC" $tns]
close $out

# ----------------------------------------------------------------------------
# Full worst path of every stage, log only
# ----------------------------------------------------------------------------

foreach stage $order {
  lassign $worst($stage) slack start end
  puts "STAGE $stage"
  if {[catch {report_checks -path_delay max -corner WC -from $start -to $end \
                -fields {fanout} -digits 1} message]} {
    puts "STAGE $stage: no report ($message)"
  }
}

report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded \
  -fields {slew cap fanout} -digits 1
