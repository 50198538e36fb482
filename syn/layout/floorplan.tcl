# the utilization is lowered where the ports need a longer edge than the cells give
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]

# two tracks between pins, as place_pins leaves by default, and a tenth of each edge lost at the corners
set pitch 0
foreach layer $::env(LAYOUT_PIN_LAYERS) {
  set pitch [expr { max($pitch, [[$tech findLayer $layer] getPitch]) }]
}
set pins [llength [$block getBTerms]]
set pin_edge [expr { $pins * 2.0 * $pitch / $dbu / 4 / 0.9 }]

set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set margin [lindex $::env(CORE_MARGIN) 0]
set core_edge [expr { $pin_edge - 2 * $margin }]
set utilization $::env(CORE_UTILIZATION)
if { $core_edge > 0 && 100.0 * $area / ($core_edge * $core_edge) < $utilization } {
  set utilization [format %.2f [expr { 100.0 * $area / ($core_edge * $core_edge) }]]
}
puts "floorplan: $pins ports need an edge of [format %.1f $pin_edge] um, [format %.0f $area] um2 of cells, utilization $utilization"
set ::env(CORE_UTILIZATION) $utilization
