# ============================================================================
# macro_clock_side.tcl : data macro clock side and pin edge track
# ============================================================================

# The macro placer may turn a macro so that its clock pin lies on the die
# edge, behind the whole macro height, where no clock buffer can be placed.
# Each macro is mirrored about its own horizontal axis when that brings its
# clock pin nearer the middle of the core. Its footprint does not change.

set block  [ord::get_db_block]
set core   [$block getCoreArea]
set middle [expr {([$core yMin] + [$core yMax]) / 2.0}]
set mirror {R0 MX MX R0 MY R180 R180 MY}
set turned 0

proc pin_distance {iterm middle} {
  set box [$iterm getBBox]
  return [expr {abs(([$box yMin] + [$box yMax]) / 2.0 - $middle)}]
}

proc place_at {inst orient x y} {
  $inst setOrient $orient
  set box [$inst getBBox]
  set location [$inst getLocation]
  $inst setLocation [expr {[lindex $location 0] + $x - [$box xMin]}] \
                    [expr {[lindex $location 1] + $y - [$box yMin]}]
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set clock [$inst findITerm clk]
  if {$clock eq "NULL" || $clock eq ""} {
    continue
  }
  set orient [$inst getOrient]
  if {![dict exists $mirror $orient]} {
    continue
  }
  set box    [$inst getBBox]
  set x      [$box xMin]
  set y      [$box yMin]
  set before [pin_distance $clock $middle]
  set status [$inst getPlacementStatus]

  $inst setPlacementStatus PLACED
  place_at $inst [dict get $mirror $orient] $x $y
  if {[pin_distance $clock $middle] < $before} {
    incr turned
  } else {
    place_at $inst $orient $x $y
  }
  $inst setPlacementStatus $status

  set box [$inst getBBox]
  if {[$box xMin] != $x || [$box yMin] != $y} {
    error "macro [$inst getName] moved while mirrored"
  }
}

puts "macro_clock_side: $turned macros mirrored"

# ----------------------------------------------------------------------------
# Pin edge on the access track
# ----------------------------------------------------------------------------

# The signal pins of a data macro are 24 nm squares on one side edge, and
# the router reaches them only by a via to the vertical layer above. Where a
# track of that layer crosses a pin inside the macro outline, or a power
# stripe of that layer runs over or beside the pin edge, the detailed router
# finds no path from the via (DRT-0255). Each macro is moved in x, by whole
# track pitches plus less than one, until the nearest track runs just outside
# the edge, its wire edge on the macro edge, and no stripe of the power grid
# comes within stripe_clearance of the edge.

set stripe_clearance 0.5

# The stripe of a layer is read from the power grid script of the flow, with
# every other command of the script ignored. Its first net is centred on the
# offset from the core edge, and the other nets follow at width plus spacing.
proc power_stripe {layer} {
  set reader [interp create]
  $reader eval {
    set stripes {}
    proc unknown {args} {}
    proc source {args} {}
    proc add_pdn_stripe {args} {
      set options {}
      for {set i 0} {$i < [llength $args]} {incr i} {
        set name [lindex $args $i]
        set value [lindex $args [expr {$i + 1}]]
        if {[string index $value 0] eq "-" || $value eq ""} {
          dict set options $name 1
        } else {
          dict set options $name $value
          incr i
        }
      }
      lappend ::stripes $options
    }
  }
  set script [open $::env(PDN_TCL)]
  $reader eval [read $script]
  close $script
  set stripes [$reader eval {set stripes}]
  interp delete $reader
  foreach options $stripes {
    if {[dict exists $options -layer] && [dict get $options -layer] eq $layer
        && [dict exists $options -pitch]} {
      return $options
    }
  }
  error "no stripe on $layer in $::env(PDN_TCL)"
}

proc pin_edge_side {inst} {
  set box  [$inst getBBox]
  set side ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      set this -1
    } elseif {[$pin xMax] == [$box xMax]} {
      set this 1
    } else {
      error "macro [$inst getName]: pin [[$iterm getMTerm] getName] is not on a side edge"
    }
    if {$side ne "" && $side != $this} {
      error "macro [$inst getName] has pins on both side edges"
    }
    set side $this
  }
  return $side
}

proc pin_layer {inst} {
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin [lindex [[$iterm getMTerm] getMPins] 0]
      return [[lindex [$pin getGeometry] 0] getTechLayer]
    }
  }
  error "macro [$inst getName] has no signal pin"
}

# distance from x to the nearest stripe metal, all in database units
proc stripe_distance {x first pitch span} {
  set phase [expr {($x - $first) % $pitch}]
  if {$phase <= $span} {
    return 0
  }
  return [expr {min($phase - $span, $pitch - $phase)}]
}

set tech  [ord::get_db_tech]
set dbu   [$block getDbUnitsPerMicron]
set moved 0
set most  0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set layer  [pin_layer $inst]
  set access [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
  set grid   [$block findTrackGrid $access]
  if {$grid eq "NULL" || [$grid getNumGridPatternsX] != 1} {
    error "no single track pattern in x on [$access getName]"
  }
  lassign [$grid getGridPatternX 0] origin count step

  set stripe [power_stripe [$access getName]]
  set width  [expr {round([dict get $stripe -width] * $dbu)}]
  set pitch  [expr {round([dict get $stripe -pitch] * $dbu)}]
  set span   [expr {2 * $width + round([dict get $stripe -spacing] * $dbu)}]
  set first  [expr {[$core xMin] + round([dict get $stripe -offset] * $dbu) - $width / 2}]
  set clear  [expr {round($stripe_clearance * $dbu)}]

  set side   [pin_edge_side $inst]
  set box    [$inst getBBox]
  set edge   [expr {$side > 0 ? [$box xMax] : [$box xMin]}]
  set target [expr {$edge + $side * [$access getWidth] / 2}]
  set rest   [expr {($target - $origin) % $step}]
  set shift  ""
  for {set candidate [expr {-$rest - $pitch / $step * $step}]} {$candidate <= $pitch} {incr candidate $step} {
    if {[stripe_distance [expr {$edge + $candidate}] $first $pitch $span] >= $clear
        && ($shift eq "" || abs($candidate) < abs($shift))} {
      set shift $candidate
    }
  }
  if {$shift eq ""} {
    error "macro [$inst getName]: no position clear of the [$access getName] stripes"
  }
  if {$shift == 0} {
    continue
  }

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  incr moved
  set most [expr {max($most, abs($shift))}]
}

puts "macro_clock_side: $moved macros moved onto the [$access getName] track phase, by up to $most database units"
