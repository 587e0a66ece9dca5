# Macro pins clear of the M5 tracks
#
# The register files have a pin on every third M4 track of their pin edge, and their own M4
# supply rails start 48 nm inside that edge. Where an M5 track crosses a pin, the router drops its
# via into the pin, and the via's M4 end comes too close to the rail. So each macro is moved by a
# few nanometres after placement: its pins onto M4 tracks, and an M5 track 12 nm outside its pin
# edge, so that the M4 end of a via on that track stops inside the pin.

proc track_phase {layer direction} {
  set block [ord::get_db_block]
  set grid [$block findTrackGrid [[ord::get_db_tech] findLayer $layer]]
  if {$direction eq "x"} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

# Shortest move that takes value to offset modulo step
proc phase_shift {value offset step} {
  set shift [expr {($offset - $value) % $step}]
  if {$shift > $step / 2} {
    set shift [expr {$shift - $step}]
  }
  return $shift
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set clearance [expr {round(0.012 * $dbu)}]
lassign [track_phase M5 x] m5_origin m5_step
lassign [track_phase M4 y] m4_origin m4_step

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]

  # One signal pin tells the pin edge and the pin rows
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }

  if {[$pin_box xMin] == [$box xMin]} {
    set dx [phase_shift [expr {[$box xMin] - $clearance}] $m5_origin $m5_step]
  } else {
    set dx [phase_shift [expr {[$box xMax] + $clearance}] $m5_origin $m5_step]
  }
  set pin_center [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set dy [phase_shift $pin_center $m4_origin $m4_step]

  # The placer locks its macros
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
  $inst setPlacementStatus $status
  puts [format "macro %s moved by %d %d dbu" [$inst getName] $dx $dy]
}
