# Register-file pins on routing tracks

# Shift each macro by less than one pitch, so that every signal pin sits on a
# track of its own layer and halfway between two tracks of the layer above.
# The register-file pins are M4 squares at the edge, 24 nm from the ends of
# the macro's own M4 supply pins. A via dropped on a pin's centre comes too
# close to those supply pins, and in the first layouts that gave thousands of
# spacing violations. Halfway between, one of the two tracks lies just outside
# the macro and takes the via clear of them.
proc nearest_offset {position tracks {bias 0}} {
  set best ""
  foreach track $tracks {
    set track [expr {$track + $bias}]
    if {$best eq "" || abs($track - $position) < abs($best - $position)} {
      set best $track
    }
  }
  return [expr {$best - $position}]
}

# Half the spacing of a track grid in one direction
proc half_pitch {tracks} {
  return [expr {([lindex $tracks 1] - [lindex $tracks 0]) / 2}]
}

set block [ord::get_db_block]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }

  # Find a signal pin and its layer
  set pin_term ""
  set layer ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set mpin [lindex [[$iterm getMTerm] getMPins] 0]
    set box [lindex [$mpin getGeometry] 0]
    if {$box ne "" && [$box getTechLayer] ne "NULL"} {
      set pin_term $iterm
      set layer [$box getTechLayer]
      break
    }
  }
  if {$pin_term eq ""} {
    continue
  }
  set upper [[ord::get_db_tech] findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
  set own_grid [$block findTrackGrid $layer]
  set upper_grid [$block findTrackGrid $upper]
  if {$own_grid eq "NULL" || $upper_grid eq "NULL"} {
    continue
  }

  # Measure the pin centre against both grids
  set rect [$pin_term getBBox]
  set centre_x [expr {([$rect xMin] + [$rect xMax]) / 2}]
  set centre_y [expr {([$rect yMin] + [$rect yMax]) / 2}]
  if {[$layer getDirection] eq "HORIZONTAL"} {
    set upper_tracks [$upper_grid getGridX]
    set shift_y [nearest_offset $centre_y [$own_grid getGridY]]
    set shift_x [nearest_offset $centre_x $upper_tracks [half_pitch $upper_tracks]]
  } else {
    set upper_tracks [$upper_grid getGridY]
    set shift_x [nearest_offset $centre_x [$own_grid getGridX]]
    set shift_y [nearest_offset $centre_y $upper_tracks [half_pitch $upper_tracks]]
  }
  if {$shift_x == 0 && $shift_y == 0} {
    continue
  }

  # Move the macro and keep it there
  set location [$inst getLocation]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {[lindex $location 0] + $shift_x}] [expr {[lindex $location 1] + $shift_y}]
  $inst setPlacementStatus LOCKED
  puts "macro_align: [$inst getName] moved by ($shift_x, $shift_y)"
}
