# Pins stay off the stretches of the left and right edge behind the macro
# columns, where M4 and all layers below it are blocked by the macros.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]

# Margin of the stretch beyond the macro, for the turn from the pin layer
set edge_margin 2.0
# A macro this near the core edge closes the edge behind it
set edge_reach 10.0

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set box [$inst getBBox]
  set low [expr {max(double([$box yMin]) / $dbu - $edge_margin, double([$die yMin]) / $dbu)}]
  set high [expr {min(double([$box yMax]) / $dbu + $edge_margin, double([$die yMax]) / $dbu)}]
  set stretch [format {%.3f-%.3f} $low $high]
  set to_left [expr {double([$box xMin] - [$core xMin]) / $dbu}]
  set to_right [expr {double([$core xMax] - [$box xMax]) / $dbu}]
  if {$to_left < $edge_reach} {
    exclude_io_pin_region -region left:$stretch
  } elseif {$to_right < $edge_reach} {
    exclude_io_pin_region -region right:$stretch
  }
}
