# Macro pin alignment

# Move each macro sideways, by less than one track, so that the edge that carries its pins lies
# on an M3 track. The router left spacing faults at every M4 pin of a fakeregfile whose edge fell
# 9 to 18 nm past a track, where a wire end stopped just short of the pin.
set block [ord::get_db_block]
set track_x [[$block findTrackGrid [[ord::get_db_tech] findLayer M3]] getGridX]
set track_origin [lindex $track_x 0]
set track_step [expr {[lindex $track_x 1] - $track_origin}]

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]

  # Find the edge that the signal pins sit on
  set edge ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      set edge [$box xMin]
    } elseif {[$pin xMax] == [$box xMax]} {
      set edge [$box xMax]
    }
    break
  }
  if {$edge eq ""} {
    continue
  }

  # Shift the macro to the nearest track
  set offset [expr {($edge - $track_origin) % $track_step}]
  if {$offset > $track_step / 2} {
    set offset [expr {$offset - $track_step}]
  }
  if {$offset != 0} {
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {[$box xMin] - $offset}] [$box yMin]
    $inst setPlacementStatus $status
    incr moved
  }
}
puts "macros: moved $moved macros onto the M3 tracks"
