# Die of a unit, sized for its cells and its pins

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]

# Sum the area of the cells and macros
set cell_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set pin_count [llength [$block getBTerms]]

# Take the larger side of a square core: the one that meets the utilization,
# or the one whose edges hold every pin on a track of the pin layers with a
# fifth of the tracks to spare. The units have far more port bits than a
# block of their area, so most of them are sized by their pins.
set pin_pitch 0.0
foreach layer_name {M4 M5} {
  set pitch [expr {double([[$tech findLayer $layer_name] getPitch]) / $dbu}]
  if {$pitch > $pin_pitch} {
    set pin_pitch $pitch
  }
}
set side_for_cells [expr {sqrt($cell_area / ($::env(CORE_UTILIZATION) / 100.0))}]
set side_for_pins [expr {$pin_count * $pin_pitch / 4.0 / 0.8}]
set side [expr {max($side_for_cells, $side_for_pins)}]
set margin 1.0
set ::env(DIE_AREA) [list 0 0 [expr {$side + 2 * $margin}] [expr {$side + 2 * $margin}]]
set ::env(CORE_AREA) [list $margin $margin [expr {$side + $margin}] [expr {$side + $margin}]]
unset ::env(CORE_UTILIZATION)
puts [format "floorplan: %.0f um2 of cells, %d pins, core side %.1f um (%.1f for the cells, %.1f for the pins)" \
  $cell_area $pin_count $side $side_for_cells $side_for_pins]
