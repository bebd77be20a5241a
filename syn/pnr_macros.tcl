# Register files of the a priori buffer, placed before the macro placer takes
# the other macros. Their pins are 0.024 um squares on M4 at the macro's edge,
# next to the macro's own M4 supply rails. Where an M5 track crosses a pin, the
# router reaches it through a via whose M4 enclosure breaks the spacing to those
# rails, so every pin is placed on an M4 track and halfway between two M5 tracks,
# and the router reaches it along M4 from outside.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set master_name fakeregfile_128x64

# row near the die centre, between the ingress and the llr unit, with the pins
# facing east and a channel of cells before the next macro's back
set row_centre_x 0.525
set row_centre_y 0.74
set gap [ord::microns_to_dbu 12.0]

proc track_grid {block layer_name axis} {
  set grid [$block findTrackGrid [[ord::get_db_tech] findLayer $layer_name]]
  set lines [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

proc signal_pins {inst} {
  set boxes {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    lappend boxes [$iterm getBBox]
  }
  return $boxes
}

# offset of a coordinate from the wanted place in its grid, in 0 .. pitch - 1
proc grid_error {value origin pitch target} {
  return [expr {(($value - $origin - $target) % $pitch + $pitch) % $pitch}]
}

lassign [track_grid $block M5 x] m5_origin m5_pitch
lassign [track_grid $block M4 y] m4_origin m4_pitch

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq $master_name} {
    lappend macros $inst
  }
}
set macros [lsort -command {apply {{a b} {string compare -nocase [$a getName] [$b getName]}}} $macros]
if {[llength $macros] == 0} {
  error "no $master_name macro to place"
}

set core [$block getCoreArea]
set width [[[lindex $macros 0] getMaster] getWidth]
set height [[[lindex $macros 0] getMaster] getHeight]
set row_width [expr {[llength $macros] * $width + ([llength $macros] - 1) * $gap}]
set x [expr {round([$core xMin] + $row_centre_x * [$core dx] - $row_width / 2.0)}]
set y [expr {round([$core yMin] + $row_centre_y * [$core dy] - $height / 2.0)}]

foreach inst $macros {
  $inst setOrient MY
  $inst setLocation $x $y

  # shift onto the grids by the first pin, then check every pin
  set pin [lindex [signal_pins $inst] 0]
  set centre_x [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set centre_y [expr {([$pin yMin] + [$pin yMax]) / 2}]
  set dx [grid_error $centre_x $m5_origin $m5_pitch [expr {$m5_pitch / 2}]]
  set dy [grid_error $centre_y $m4_origin $m4_pitch 0]
  $inst setLocation [expr {$x - $dx}] [expr {$y - $dy}]
  $inst setPlacementStatus FIRM

  foreach pin [signal_pins $inst] {
    set centre_x [expr {([$pin xMin] + [$pin xMax]) / 2}]
    set centre_y [expr {([$pin yMin] + [$pin yMax]) / 2}]
    if {[grid_error $centre_x $m5_origin $m5_pitch [expr {$m5_pitch / 2}]] != 0
        || [grid_error $centre_y $m4_origin $m4_pitch 0] != 0} {
      error "[$inst getName]: pin at [ord::dbu_to_microns $centre_x] [ord::dbu_to_microns $centre_y] is off the track grid"
    }
  }
  set box [$inst getBBox]
  puts [format "placed %s at %.3f %.3f %s" [$inst getName] [ord::dbu_to_microns [$box xMin]] \
    [ord::dbu_to_microns [$box yMin]] [$inst getOrient]]
  set x [expr {$x + $width + $gap}]
}
