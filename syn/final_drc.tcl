# Design rules of the final layout by OpenROAD

# Read the routed layout as DEF, because OpenROAD cannot read the flow's database
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef [split [string trim [expr {[info exists ::env(ADDITIONAL_LEFS)] ? $::env(ADDITIONAL_LEFS) : ""}]]] {
  if {$lef ne ""} {
    read_lef $lef
  }
}
set layout [expr {[info exists ::env(DRC_DEF)] ? $::env(DRC_DEF) : "$::env(RESULTS_DIR)/6_final.def"}]
read_def $layout
set_thread_count $::env(NUM_CORES)

# Read the markers of a report as lists of type, layer and box in database units
proc read_markers {file_name} {
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  set markers {}
  set types 0
  set channel [open $file_name r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {[regexp {^violation type: (.*)$} $line -> type]} {
      incr types
      continue
    }
    if {[regexp {^bbox = \(([-\d.]+), ([-\d.]+)\) - \(([-\d.]+), ([-\d.]+)\) on Layer (\S+)} $line -> \
      x0 y0 x1 y1 layer]} {
      set box [lmap value [list $x0 $y0 $x1 $y1] { expr {round($value * $dbu)} }]
      lappend markers [list $type $layer $box]
    }
  }
  close $channel
  if {$types != [llength $markers]} {
    error "$file_name: $types violations but [llength $markers] boxes read"
  }
  return $markers
}

proc boxes_touch {a b} {
  lassign $a ax0 ay0 ax1 ay1
  lassign $b bx0 by0 bx1 by1
  expr {$ax0 <= $bx1 && $bx0 <= $ax1 && $ay0 <= $by1 && $by0 <= $ay1}
}

# Check the layout in boxes of PNR_DRC_BOX um, because a check holds every tile of its box in memory until
# it ends (over 10 GB for a whole die of 137 um, 2.8 GB for a box of 40 um and 0.9 GB for one of 15 um)
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [[ord::get_db_block] getDieArea]
set step [expr {round([expr {[info exists ::env(PNR_DRC_BOX)] ? $::env(PNR_DRC_BOX) : 20}] * $dbu)}]
set drc_file $::env(REPORTS_DIR)/7_drc_openroad.rpt
set box_file $::env(OBJECTS_DIR)/7_drc_openroad_box.rpt
set markers {}
set boxes 0
for {set x [$die xMin]} {$x < [$die xMax]} {incr x $step} {
  for {set y [$die yMin]} {$y < [$die yMax]} {incr y $step} {
    set area_box [list $x $y [expr {min($x + $step, [$die xMax])}] [expr {min($y + $step, [$die yMax])}]]
    file delete -force $box_file
    drt::check_drc -box $area_box -output_file $box_file
    if {![file exists $box_file]} {
      error "no report $box_file from the design rule check in the box $area_box"
    }
    foreach marker [read_markers $box_file] {
      if {![info exists seen($marker)]} {
        set seen($marker) 1
        lappend markers $marker
      }
    }
    incr boxes
  }
}
set channel [open $drc_file w]
foreach marker $markers {
  lassign $marker type layer box
  puts $channel "$type | $layer | $box"
}
close $channel
puts "drc_boxes $boxes"
puts "drc_markers_whole [llength $markers]"

# Check each marker again in a box of its own, and count it only when found again. Every check reads the
# shapes of a tile only 2 um beyond its edges and keeps the markers of that margin, where wires are cut
# short, while a small box around a marker runs only the tiles that hold it. A box around several markers
# of one tile found margin markers again on ksc_fma_pipe, because it ran the neighbouring tiles as well.
set confirmed_file $::env(REPORTS_DIR)/7_drc_openroad_confirmed.rpt
set confirmed 0
foreach marker $markers {
  lassign $marker type layer box
  lassign $box x0 y0 x1 y1
  set own_box([list [expr {$x0 - 1}] [expr {$y0 - 1}] [expr {$x1 + 1}] [expr {$y1 + 1}]]) 1
}
puts "drc_check_boxes_again [array size own_box]"

set channel [open $confirmed_file w]
foreach marker $markers {
  lassign $marker type layer box
  lassign $box x0 y0 x1 y1
  set check_box [list [expr {$x0 - 1}] [expr {$y0 - 1}] [expr {$x1 + 1}] [expr {$y1 + 1}]]
  if {![info exists box_markers($check_box)]} {
    file delete -force $box_file
    drt::check_drc -box $check_box -output_file $box_file
    if {![file exists $box_file]} {
      error "no report $box_file from the design rule check in the box $check_box"
    }
    set box_markers($check_box) [read_markers $box_file]
  }
  set found 0
  foreach again $box_markers($check_box) {
    lassign $again again_type again_layer again_box
    if {$again_type eq $type && $again_layer eq $layer && [boxes_touch $again_box $box]} {
      set found 1
      break
    }
  }
  puts $channel "[expr {$found ? "confirmed" : "not found again"}] $type $layer $box"
  incr confirmed $found
}
close $channel
puts "drc_markers_unconfirmed [expr {[llength $markers] - $confirmed}]"
puts "drc_violations $confirmed"
exit
