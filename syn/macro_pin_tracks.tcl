# Macro pins between vertical tracks

# The router lands a via on a macro pin that a track of the layer above crosses, and the metal around that
# via then reaches the power stripes that begin 0.048 um inside the macro. Each macro is therefore moved
# sideways by at most half a track pitch, so that its pins lie midway between two of those tracks and are
# reached by a stub from outside.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Count the signal pins by the middle of their x extent
  set layer ""
  set centres [dict create]
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        set layer [$shape getTechLayer]
      }
    }
    set box [$iterm getBBox]
    dict incr centres [expr {([$box xMin] + [$box xMax]) / 2.0}]
  }
  if {$layer eq "" || [$layer getDirection] ne "HORIZONTAL"} {
    puts "macro [$inst getName] keeps its place: its pins are not on a horizontal layer"
    continue
  }
  set centre [lindex [lsort -stride 2 -index 1 -integer -decreasing $centres] 0]
  if {[dict size $centres] > 1} {
    puts "macro [$inst getName]: pins at [dict size $centres] x positions, those of most pins are aligned"
  }

  # Find the midway points of the tracks of the layer above
  set above [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
  set tracks [[$block findTrackGrid $above] getGridX]
  set step [expr {[lindex $tracks 1] - [lindex $tracks 0]}]
  set origin [lindex $tracks 0]
  set offset [expr {fmod($centre - $origin, $step)}]
  set shift [expr {round($step / 2.0 - $offset)}]

  # Take the other side where the macro would leave the core
  set box [$inst getBBox]
  if {[$box xMin] + $shift < [$core xMin] || [$box xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift > 0 ? $shift - $step : $shift + $step}]
  }

  # Move the macro, which the placer has locked, and lock it again
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] \
    -location [list [expr {double([$box xMin] + $shift) / $dbu}] [expr {double([$box yMin]) / $dbu}]] \
    -orientation [$inst getOrient] -exact
  $inst setPlacementStatus $status
  puts [format "macro %s moved by %.3f um, its pins midway between tracks of %s %.3f um apart" \
    [$inst getName] [expr {double($shift) / $dbu}] [$above getName] [expr {double($step) / $dbu}]]
}
