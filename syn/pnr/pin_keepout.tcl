# Before detailed route: an M5 routing blockage just inside the pin column of each macro named in
# MACRO_PIN_KEEPOUT_MASTERS, MACRO_PIN_KEEPOUT um deep and as tall as the macro.
#
# In fakeregfile_128x64 the M4 supply stripes begin 24 nm inside the pins, and M4 wider than 24 nm needs
# 72 nm of space. A via dropped onto a pin from an M5 track over the macro puts its M4 enclosure next to a
# stripe, and the router could not always take those back. With the blockage it reaches the pins from
# outside the macro only. The M5 straps keep MACRO_PIN_STRAP_CLEARANCE from the pins, so none is cut.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set m5 [[ord::get_db_tech] findLayer M5]
set depth [expr {round($::env(MACRO_PIN_KEEPOUT) * $dbu)}]

set blocked 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [$master getName] ni $::env(MACRO_PIN_KEEPOUT_MASTERS)} continue

  # Pin column and the side it faces
  set box [$inst getBBox]
  set column ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} continue
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      set column [list [$pin xMax] [expr {[$pin xMax] + $depth}]]
    } elseif {[$pin xMax] == [$box xMax]} {
      set column [list [expr {[$pin xMin] - $depth}] [$pin xMin]]
    }
    break
  }
  if {$column eq ""} {
    error "pin_keepout: no pin column found on [$inst getName]"
  }

  lassign $column x0 x1
  odb::dbObstruction_create $block $m5 $x0 [$box yMin] $x1 [$box yMax]
  incr blocked
}
puts "pin_keepout: M5 blocked inside the pins of $blocked macros"
