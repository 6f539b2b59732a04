# ============================================================================
# edge_timing.tcl : slice nets between units, with WC arrival and slack
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# A pin property read before the timing graph exists crashes the reader
puts "edge_timing: worst setup slack [sta::worst_slack -max]"

# ----------------------------------------------------------------------------
# Nets of the slice's own module
# ----------------------------------------------------------------------------

# The flat names of cells inside a carved unit begin with the unit instance
# (u_trk_file_u_line_buf/), and the slice's own cells have no prefix (-).
# Every net of the slice's module that reaches more than one unit, or a
# slice port, is written with the rise and fall arrival and slack of each
# of its pins, INF where no path is timed.
set out [open $::env(WORK_HOME)/edge_timing.txt w]
set block [ord::get_db_block]
set nets 0
foreach db_net [$block getNets] {
  set name [$db_net getName]
  if {[string first / $name] >= 0} {
    continue
  }
  set net [sta::find_net $name]
  if {$net eq "NULL" || $net eq ""} {
    error "edge_timing: net $name is not in the timing graph"
  }

  set lines {}
  set units {}
  foreach pin [get_pins -of_objects $net] {
    set inst [get_full_name [get_cells -of_objects $pin]]
    set slash [string first / $inst]
    set unit [expr {$slash < 0 ? "-" : [string range $inst 0 [expr {$slash - 1}]]}]
    dict set units $unit 1
    set timing {}
    foreach property {arrival_max_rise arrival_max_fall slack_max_rise slack_max_fall} {
      lappend timing [get_property $pin $property]
    }
    lappend lines "pin $unit [get_property $pin direction] [join $timing]"
  }
  set ports [get_ports -quiet -of_objects $net]
  if {[dict size $units] < 2 && [llength $ports] == 0} {
    continue
  }

  puts $out "net [get_full_name $net]"
  foreach port $ports {
    puts $out "port [get_full_name $port] [get_property $port direction]"
  }
  foreach line $lines {
    puts $out $line
  }
  incr nets
}
close $out
puts "edge_timing: $nets nets"
