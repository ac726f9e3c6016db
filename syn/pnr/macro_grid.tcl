# After macro placement: each listed RAM macro moves by at most 24 nm so that the nearest M5 track outside
# its pins lies a set distance from the pin centres (pitch 48 nm, so 24 is midway between two tracks).
# The pins are 24 nm squares on M4 along one edge, between the macro's own supply stripes. Where an M5
# track crossed a pin, the router dropped a via onto it whose M4 enclosure reached the stripes, and left
# hundreds of violations per macro. Clear of the tracks it reaches the pins on M4 from outside.
# MACRO_PIN_TRACK_OFFSETS pairs an instance name (a path component, or * for all) with that distance in nm.
# The first pair that matches a macro counts, and a macro that matches none stays where it is.
set block [ord::get_db_block]
set grid [expr {48 * [$block getDbUnitsPerMicron] / 1000}]
set track [expr {12 * [$block getDbUnitsPerMicron] / 1000}]

proc macro_offset {name} {
  set name [string map {\\ {}} $name]
  foreach {pattern offset} $::env(MACRO_PIN_TRACK_OFFSETS) {
    if {$pattern eq "*" || [regexp "(^|\[./\])[string map {. \\.} $pattern]\[./\]" $name]} {
      return $offset
    }
  }
  return ""
}

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} continue
  set offset_nm [macro_offset [$inst getName]]
  if {$offset_nm eq ""} {
    puts "macro_grid: [$inst getName] left in place"
    continue
  }
  set offset [expr {$offset_nm * [$block getDbUnitsPerMicron] / 1000}]
  set box [$inst getBBox]

  # Left edge of the pins, from the first signal pin on the macro's outline
  set pin_left ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} continue
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin] || [$pin xMax] == [$box xMax]} {
      set pin_left [$pin xMin]
      set outward [expr {[$pin xMin] == [$box xMin] ? -1 : 1}]
      set pin_width [expr {[$pin xMax] - [$pin xMin]}]
    }
    break
  }
  if {$pin_left eq ""} continue

  # Pin centre at the offset from a track, on the side away from the macro
  set target [expr {$track - $outward * $offset - $pin_width / 2}]
  set shift [expr {($target - $pin_left) % $grid}]
  if {$shift > $grid / 2} {
    set shift [expr {$shift - $grid}]
  }
  if {$shift == 0} continue
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_grid: [$inst getName] moved by $shift"
  incr moved
}
puts "macro_grid: $moved macros moved"
