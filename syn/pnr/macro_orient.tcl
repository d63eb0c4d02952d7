# Macros turned so that their pins lie on the left edge. The register-file
# macros of the platform leave the router spacing faults at their pins when
# they are mirrored about the vertical axis (S and FN), so each such macro is
# mirrored back in place (S to FS, FN to N).
set flips [dict create R180 MX MY R0]

foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set orient [$inst getOrient]
  if {![dict exists $flips $orient]} {
    continue
  }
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
