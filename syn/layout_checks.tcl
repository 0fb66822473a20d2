# Checks of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
source_step_tcl PRE FINAL_REPORT

# Stop if the corners were not split into their own scenes
foreach corner $::env(PNR_CORNERS) {
  if {[catch {get_scenes $corner} scene] || [llength $scene] != 1} {
    error "layout checks: no timing scene for corner $corner"
  }
}

# Propagate the clock in the mode of every corner
foreach corner $::env(PNR_CORNERS) {
  set_mode [string tolower $corner]
  set_propagated_clock [all_clocks]
}
set_mode [string tolower [lindex $::env(PNR_CORNERS) 0]]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_file $::env(REPORTS_DIR)/7_checks.rpt
set report [open $report_file w]
set block [ord::get_db_block]

# Cells and their area, without fillers and taps
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report [format "area_um2 %.1f" $area]
set die [$block getDieArea]
puts $report [format "die_um %.2f %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]

# Worst setup and hold slack at each corner, in ps
foreach corner $::env(PNR_CORNERS) {
  foreach {delay name} {max setup min hold} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if {$path eq ""} {
      error "layout checks: no $name path at corner $corner"
    }
    set slack [get_property $path slack]
    set from [get_full_name [get_property $path startpoint]]
    set to [get_full_name [get_property $path endpoint]]
    puts $report [format "%s_slack_ps %s %.1f %s %s" $name $corner $slack $from $to]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $report "unrouted_nets $unrouted"

# Design rules of the routed layout, checked again from the final database
set drc_file $::env(REPORTS_DIR)/7_drc.rpt
file delete -force $drc_file
drt::check_drc -output_file $drc_file
if {![file exists $drc_file]} {
  error "no report $drc_file from the design rule check"
}
set violations 0
set channel [open $drc_file r]
foreach line [split [read $channel] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr violations
  }
}
close $channel
puts $report "drc_violations $violations"
close $report
puts "wrote $report_file"
exit
