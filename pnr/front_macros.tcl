# =============================================================================
# front_macros.tcl : places the array's two half engines
# =============================================================================

# The half brings its ports out on its east edge. The first half keeps that
# edge to the middle of the core and the second is mirrored, so that both face
# the channel between them, where the front end's cells are placed. Both
# touch the top of the core, and the strip below them is left for cells and
# pins.
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set halves {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend halves $inst
  }
}
set halves [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $halves]
if {[llength $halves] != 2} {
  error "front_macros.tcl: expected two half engines, found [llength $halves] blocks"
}

set master [[lindex $halves 0] getMaster]
set width  [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set top    [expr {double([$core yMax]) / $dbu - $height}]
set left   [expr {double([$core xMin]) / $dbu}]
set right  [expr {double([$core xMax]) / $dbu - $width}]

foreach inst $halves x [list $left $right] orientation {R0 MY} {
  place_macro -macro_name [string map {[ \\[ ] \\]} [$inst getName]] -location [list $x $top] \
    -orientation $orientation
  $inst setPlacementStatus LOCKED
  puts "front_macros.tcl: [$inst getName] at [$inst getLocation] [$inst getOrient]"
}
