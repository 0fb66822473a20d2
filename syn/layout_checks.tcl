# Checks of a finished layout

# Remove the report of an earlier run, so that a run that stops early leaves none to be read as passed
set report_file $::env(REPORTS_DIR)/7_checks.rpt
file delete -force $report_file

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

# Read the extracted parasitics. Without -corner they annotate the scene of every corner, which the
# count of bare nets below checks scene by scene.
read_spef $::env(RESULTS_DIR)/6_final.spef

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
if {$cells == 0} {
  error "layout checks: the layout has no cells"
}
puts $report "cells $cells"
puts $report [format "area_um2 %.1f" $area]
set die [$block getDieArea]
puts $report [format "die_um %.2f %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]

# Worst setup and hold slack at each corner, in ps. The slack is rounded down to 0.1 ps, so that a
# slack of a few hundredths below zero still reads negative.
foreach corner $::env(PNR_CORNERS) {
  foreach {delay name} {max setup min hold} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if {$path eq ""} {
      error "layout checks: no $name path at corner $corner"
    }
    set slack [expr {floor([get_property $path slack] * 10.0) / 10.0 + 0.0}]
    set from [get_full_name [get_property $path startpoint]]
    set to [get_full_name [get_property $path endpoint]]
    puts $report [format "%s_slack_ps %s %.1f %s %s" $name $corner $slack $from $to]
  }
}

# Routed nets without wire capacitance in each corner's scene, at early and late timing. This follows the
# slacks, because once the scenes are timed the capacitances are read in seconds rather than minutes.
foreach corner $::env(PNR_CORNERS) {
  set scene [get_scenes $corner]
  set routed 0
  set bare 0
  foreach net [get_nets *] {
    set db_net [sta::sta_to_db_net $net]
    if {$db_net eq "NULL" || [$db_net isSpecial] || [$db_net getWire] eq "NULL"} {
      continue
    }
    incr routed
    if {[$net wire_capacitance $scene min] <= 0.0 || [$net wire_capacitance $scene max] <= 0.0} {
      incr bare
    }
  }
  puts $report "parasitics $corner routed_nets $routed bare_nets $bare"
}

# Clock periods and ports without a minimum or a maximum delay, in the mode of each corner
foreach corner $::env(PNR_CORNERS) {
  set mode [string tolower $corner]
  set_mode $mode
  if {[llength [get_clocks -quiet core_clk]] != 1} {
    error "layout checks: no clock core_clk in mode $mode"
  }
  foreach clock [all_clocks] {
    puts $report [format "clock_period_ps %s %s %.1f" $mode [get_name $clock] [get_property $clock period]]
  }
  set passed [tee -quiet -variable setup_text {check_setup -no_input_delay -no_output_delay -verbose}]
  set missing 0
  set listed 0
  foreach line [split $setup_text "\n"] {
    if {[regexp {There (is|are) (\d+) (input|output) ports? missing set_(input|output)_delay} $line -> - count]} {
      incr missing $count
    } elseif {[regexp {^\s+(\S+)\s*$} $line -> port]} {
      incr listed
      puts "port without delays in mode $mode: $port"
    } elseif {[string trim $line] ne ""} {
      error "layout checks: unparsed line of the port delay check: $line"
    }
  }
  if {$passed ni {0 1} || $passed != ($missing == 0) || $listed != $missing} {
    error "layout checks: port delay check in mode $mode returned '$passed' and listed $listed of $missing ports"
  }
  puts $report "ports_without_delays $mode $missing"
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

# Nets whose metal leaves a pin unconnected, by the router's own check
if {[info exists ::env(PNR_WIRING_CHECK_TCL)] && $::env(PNR_WIRING_CHECK_TCL) ne ""} {
  if {![file isfile $::env(PNR_WIRING_CHECK_TCL)]} {
    error "layout checks: no wiring check $::env(PNR_WIRING_CHECK_TCL)"
  }
  source $::env(PNR_WIRING_CHECK_TCL)
  puts $report "open_nets [llength $wiring_open_nets]"
  puts $report "wiring_faults $wiring_fault_count"
} else {
  puts "no wiring check: PNR_WIRING_CHECK_TCL is not set"
}

# Design rules of the routed layout, checked again from the final database. Every line of the report must
# belong to a violation, so that a report of another form is never read as clean.
set drc_file $::env(REPORTS_DIR)/7_drc.rpt
file delete -force $drc_file
drt::check_drc -output_file $drc_file
if {![file exists $drc_file]} {
  error "no report $drc_file from the design rule check"
}
set violations 0
set boxes 0
set channel [open $drc_file r]
set lines [split [read $channel] "\n"]
close $channel
foreach line $lines {
  set line [string trim $line]
  if {[string match "violation type:*" $line]} {
    incr violations
  } elseif {[string match "bbox =*" $line]} {
    incr boxes
  } elseif {$line ne "" && ![string match "srcs:*" $line]} {
    error "layout checks: unparsed line of $drc_file: $line"
  }
}
if {$boxes != $violations} {
  error "layout checks: $violations violations with $boxes boxes in $drc_file"
}
puts $report "drc_violations $violations"
close $report
puts "wrote $report_file"
exit
