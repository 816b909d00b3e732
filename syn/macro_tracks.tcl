# ============================================================================
# macro_tracks.tcl : centres macro pin columns between upper-layer tracks
# ============================================================================

# The register file has its M4 pins 24 nm from the ends of its own M4 supply
# rails. Where a track of the layer above crosses a pin, the router enters
# the pin through a via whose M4 enclosure overhangs the pin towards the
# rails and breaks their spacing. Each macro is therefore moved along x,
# by at most half a track pitch, so that its pin column lies midway between
# two tracks and every pin is entered by a plain M4 wire.

proc pin_column {inst} {
  set column {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && [$layer getType] eq "ROUTING"} {
          break
        }
      }
    }
    set pin [$iterm getBBox]
    if {$column eq {}} {
      set column [list $layer [$pin xMin] [$pin xMax]]
    } else {
      lassign $column layer lx ux
      set column [list $layer [expr {min($lx, [$pin xMin])}] [expr {max($ux, [$pin xMax])}]]
    }
  }
  return $column
}

proc track_shift {block layer center} {
  set above [[$layer getUpperLayer] getUpperLayer]
  set grid  [$block findTrackGrid $above]
  set xs    [lsort -integer [$grid getGridX]]
  set pitch [expr {[lindex $xs 1] - [lindex $xs 0]}]
  set first [lindex $xs 0]
  set index [expr {int(floor(double($center - $first - $pitch / 2) / $pitch + 0.5))}]
  set midway [expr {$first + $pitch / 2 + $index * $pitch}]
  return [list [expr {$midway - $center}] $pitch [$above getName]]
}

set block [ord::get_db_block]
set core  [$block getCoreArea]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set column [pin_column $inst]
  if {$column eq {}} {
    continue
  }
  lassign $column layer pin_lx pin_ux
  if {[$layer getDirection] ne "HORIZONTAL"} {
    continue
  }
  lassign [track_shift $block $layer [expr {($pin_lx + $pin_ux) / 2}]] shift pitch above

  # Stay inside the core
  set box [$inst getBBox]
  if {[$box xMin] + $shift < [$core xMin]} {
    incr shift $pitch
  } elseif {[$box xMax] + $shift > [$core xMax]} {
    incr shift -$pitch
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "Moved [$inst getName] by $shift DBU to centre its pins between $above tracks"
}
