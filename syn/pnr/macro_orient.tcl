# Macros turned so that their pins lie on the left edge, then set on the
# routing grid. The register-file macros of the platform leave the router
# spacing faults at their pins when they are mirrored about the vertical axis
# (S and FN), so each such macro is mirrored back in place (S to FS, FN to N).
set flips [dict create R180 MX MY R0]

# The pins are M4 squares 24 nm from the macro's own M4 power straps. A via
# from M5 that lands on the pin itself puts its M4 enclosure within 25 nm of
# a strap, which breaks the end-of-line keepout, so we shift each macro until
# an M5 track runs 6 nm outside its pin edge. The via then overlaps the pin by
# 6 nm and its enclosure stops 31 nm short of the straps.
set via_outside 6

set block [ord::get_db_block]
set tech [ord::get_db_tech]
lassign [[$block findTrackGrid [$tech findLayer M5]] getGridPatternX 0] m5_origin m5_count m5_pitch
lassign [[$block findTrackGrid [$tech findLayer M4]] getGridPatternY 0] m4_origin m4_count m4_pitch

proc move_inst {inst dx dy} {
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
  $inst setPlacementStatus $status
}

# Smallest shift that brings a coordinate onto a grid
proc grid_shift {value origin pitch} {
  set shift [expr {($origin - $value) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  return $shift
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Orientation
  set orient [$inst getOrient]
  if {[dict exists $flips $orient]} {
    set old_box [$inst getBBox]
    set old_x [$old_box xMin]
    set old_y [$old_box yMin]
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setOrient [dict get $flips $orient]
    set new_box [$inst getBBox]
    lassign [$inst getLocation] x y
    $inst setLocation [expr {$x + $old_x - [$new_box xMin]}] [expr {$y + $old_y - [$new_box yMin]}]
    $inst setPlacementStatus $status
    puts "macro [$inst getName]: $orient turned to [$inst getOrient]"
  }

  # Grid
  set pin_left ""
  set pin_y ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$pin_left eq "" || [$box xMin] < $pin_left} {
      set pin_left [$box xMin]
    }
    if {$pin_y eq ""} {
      set pin_y [expr {([$box yMin] + [$box yMax]) / 2}]
    }
  }
  if {$pin_left eq ""} {
    continue
  }
  set dx [grid_shift [expr {$pin_left - $via_outside}] $m5_origin $m5_pitch]
  set dy [grid_shift $pin_y $m4_origin $m4_pitch]
  move_inst $inst $dx $dy
  set box [$inst getBBox]
  puts "macro [$inst getName]: [$inst getOrient] at [$box xMin] [$box yMin], moved by $dx $dy"
}
