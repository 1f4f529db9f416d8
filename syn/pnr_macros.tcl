# Macro pin alignment

# Move each macro sideways by a few tracks at most, so that the router can reach its M4 pins both
# along M4 and down from M5. An M4 wire ends on an M3 track, so the outer edge of the pins must
# lie on one, or the wire stops a few nm short of the pin. A via from M5 lands on M4 23 nm to
# either side of its track, wider than the 24 nm pin, so an M5 track must lie just outside the
# pin's outer edge, or the landing comes within spacing of the macro's M4 power rails.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set m3 [$tech findLayer M3]
set m4 [$tech findLayer M4]
set m5 [$tech findLayer M5]

# Read the track grids
proc track_grid {block layer} {
  set tracks [[$block findTrackGrid $layer] getGridX]
  return [list [lindex $tracks 0] [expr {[lindex $tracks 1] - [lindex $tracks 0]}]]
}
lassign [track_grid $block $m3] m3_origin m3_step
lassign [track_grid $block $m5] m5_origin m5_step

# Take the M4 landing of the M4 to M5 via
set landing ""
foreach via [$tech getVias] {
  set layers [lmap box [$via getBoxes] { [$box getTechLayer] getName }]
  if {"M4" in $layers && "M5" in $layers} {
    foreach box [$via getBoxes] {
      if {[[$box getTechLayer] getName] eq "M4"} {
        set landing [expr {[$box getDX] / 2}]
      }
    }
    break
  }
}
if {$landing eq ""} {
  puts "macros: no via from M4 to M5 in the technology"
  exit 1
}

# Keep the landing this far inside the pin at both ends
set margin [expr {[$block getDbUnitsPerMicron] * 4 / 1000}]

# Tell whether an M5 track lands a via cleanly on a pin whose outer edge is at x
proc clean_landing {x side pin_width origin step landing margin} {
  set below [expr {$x - ($x - $origin) % $step}]
  if {$side eq "left"} {
    set low [expr {$margin - $landing}]
    set high [expr {$pin_width - $landing - $margin}]
  } else {
    set low [expr {$landing - $pin_width + $margin}]
    set high [expr {$landing - $margin}]
  }
  foreach track [list [expr {$below - $step}] $below [expr {$below + $step}]] {
    set offset [expr {$track - $x}]
    if {$offset >= $low && $offset <= $high} {
      return 1
    }
  }
  return 0
}

set core [$block getCoreArea]
set moved 0
set failed 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]

  # Find the edge that the signal pins sit on
  set side ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set pin_width [expr {[$pin xMax] - [$pin xMin]}]
    if {[$pin xMin] == [$box xMin]} {
      set side left
      set edge [$box xMin]
    } elseif {[$pin xMax] == [$box xMax]} {
      set side right
      set edge [$box xMax]
    }
    break
  }
  if {$side eq ""} {
    puts "macros: [$inst getName] has no signal pins on a side edge, left in place"
    continue
  }

  # Take the smallest shift that puts the edge on an M3 track with a clean M5 landing
  set shift ""
  for {set step 0} {$step <= $m3_step * $m5_step} {incr step} {
    foreach candidate [lsort -unique [list $step [expr {-$step}]]] {
      set x [expr {$edge + $candidate}]
      if {($x - $m3_origin) % $m3_step != 0
          || ![clean_landing $x $side $pin_width $m5_origin $m5_step $landing $margin]} {
        continue
      }
      if {[$box xMin] + $candidate < [$core xMin] || [$box xMax] + $candidate > [$core xMax]} {
        continue
      }
      set shift $candidate
      break
    }
    if {$shift ne ""} {
      break
    }
  }
  if {$shift eq ""} {
    puts "macros: no aligned position for [$inst getName] near x [$box xMin]"
    incr failed
    continue
  }

  # Shift the macro
  if {$shift != 0} {
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {[$box xMin] + $shift}] [$box yMin]
    $inst setPlacementStatus $status
    incr moved
  }
  puts "macros: [$inst getName] pins $side, moved by $shift"
}
puts "macros: moved $moved macros onto the M3 and M5 tracks"
if {$failed > 0} {
  exit 1
}
