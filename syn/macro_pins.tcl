# Macro pins off the via tracks

# A macro whose edge pins lie on the M5 tracks is moved a quarter of the M5
# pitch away from its pins. A via dropped from such a track onto a pin has an
# M4 pad that reaches into the end-of-line keep-out of the macro's own supply
# stripes, which end next to the pins. The fetch unit's counter table macro
# failed routing that way with one violation at each pin beside a stripe.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set grid_x [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set origin [lindex $grid_x 0]
set pitch [expr {[lindex $grid_x 1] - $origin}]
set shift [expr {$pitch / 4}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Find the signal pins and their side
  set box [$inst getBBox]
  set middle [expr {([$box xMin] + [$box xMax]) / 2}]
  set on_track 0
  set pins 0
  set pin_x_sum 0
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin_box [$iterm getBBox]
    set center [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
    incr pins
    incr pin_x_sum $center
    if {($center - $origin) % $pitch == 0} {
      incr on_track
    }
  }
  if {$pins == 0 || $on_track * 2 < $pins} {
    puts "macro_pins: [$inst getName]: $on_track of $pins pins on M5 tracks, kept"
    continue
  }

  # Move away from the pin side
  set step [expr {$pin_x_sum / $pins > $middle ? -$shift : $shift}]
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $step}] $y
  $inst setPlacementStatus $status
  puts "macro_pins: [$inst getName]: $on_track of $pins pins on M5 tracks, moved by $step dbu"
}
