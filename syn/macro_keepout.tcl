# Keep-out along macro pin edges

set block [ord::get_db_block]
set width [$block micronsToDbu $::env(SCP_PIN_KEEPOUT)]

# Block cells beside the pin edge of each macro, so that the router can reach every pin. The
# register files have their pins on the left edge, which mirroring in x moves to the right.
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  if {[$inst getOrient] in {R180 MY}} {
    set left [$box xMax]
    set right [expr {$left + $width}]
  } else {
    set right [$box xMin]
    set left [expr {$right - $width}]
  }
  odb::dbBlockage_create $block $left [$box yMin] $right [$box yMax]
  puts "pin keep-out: [$inst getName] ([$inst getOrient]), $::env(SCP_PIN_KEEPOUT) um"
}
