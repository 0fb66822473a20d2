# Synthesis and timing at the slow corner

# Read one SYN_* setting of the environment, which syn/syn.mk sets
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default ne ""} {
    return $default
  }
  error "synthesis: $name is not set"
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]
set threads [setting SYN_THREADS 4]
set reset [setting SYN_RESET rst_ni]
set path_count [setting SYN_PATHS 10]
set macros [setting SYN_MACROS none]
file mkdir $out

# Remove the results of an earlier run, so a failed run leaves none behind
file delete -force $out/$top.v $out/summary.txt $out/stages

puts "== synthesis of $top into $out ($threads threads)"
set_thread_count $threads

# Read the standard cells first, because the first library sets the time unit
foreach lib [setting SYN_LIBS] {
  puts "-- library $lib"
  read_liberty $lib
}
foreach pattern [setting SYN_DONT_USE] {
  set_dont_use -quiet $pattern
}

# Read the RTL without assertions
set include_args {}
foreach dir [setting SYN_INCDIRS] {
  lappend include_args -include $dir
}
# Give the top the parameters that its parent sets, for a unit synthesized alone
set param_args {}
if {[info exists ::env(SYN_PARAMS)]} {
  foreach param $::env(SYN_PARAMS) {
    puts "-- parameter $param"
    lappend param_args -parameter $param
  }
}
read_rtl -top $top -ignore_assertions {*}$include_args {*}$param_args {*}[setting SYN_SOURCES]

# Raise the limit on memories built from registers for a trial only, because larger arrays belong in macros
set memory_limit [setting SYN_MEMORY_MAX_BITS 4096]
if {$memory_limit != 4096} {
  puts "-- trial run: memories of up to $memory_limit bits are built from registers"
}
set_memory_limit $memory_limit

# Keep register polarity for the equivalence check
set_design_rules -same_polarity
set_reset_inputs $reset

read_sdc [setting SYN_SDC]

# Aim at 88% of the period, because gatesyn's full aim left register paths of the core up to 394 ps short
set_layout_estimate -figures {aim 0.88}

# Write the inner stages beside the netlist when asked, as hints for the equivalence check of a large unit
puts "-- synthesizing"
if {[setting SYN_STAGES 0]} {
  synthesize -stages $out/stages
} else {
  synthesize
}

# Netlist
write_netlist $out/$top.v

# Reports
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_worst_slack -max > $out/slack.rpt
report_tns -max > $out/tns.rpt
report_checks -path_count $path_count -format end > $out/endpoints.rpt
report_checks -path_count $path_count > $out/paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# Paths between registers alone, apart from the port budgets of the constraints
set register_starts [all_registers -clock_pins]
set register_ends [all_registers -data_pins]
report_checks -from $register_starts -to $register_ends -path_count $path_count -format end > $out/internal_endpoints.rpt
report_checks -from $register_starts -to $register_ends > $out/internal_path.rpt
report_memories > $out/memories.rpt

# Count library macros, which must stay instances of their cells
set macro_count 0
if {$macros ne "none"} {
  foreach cell [get_cells *] {
    if {[lsearch -exact $macros [get_property $cell ref_name]] >= 0} {
      incr macro_count
    }
  }
}

# Summarize from the reports just written
proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

set results [read_text $out/results.rpt]
regexp -line {^cells ([0-9]+)} $results -> cells
regexp -line {^registers ([0-9]+)} $results -> registers
regexp -line {^area ([0-9.]+)} $results -> area
set slack [worst_slack -max]
set tns [total_negative_slack -max]

# Take the worst endpoint and its startpoint
set start none
set end none
regexp -line {^Endpoint (\S+), slack \S+, from (\S+)} [read_text $out/endpoints.rpt] -> end start

# Take the worst path between registers
set internal_slack none
set internal_start none
set internal_end none
regexp -line {^Endpoint (\S+), slack (\S+), from (\S+)} [read_text $out/internal_endpoints.rpt] -> internal_end internal_slack internal_start
if {$internal_slack ne "none"} {
  set internal_slack [format %.1f $internal_slack]
}

# Take the worst slack of each section of the layout estimate, which adds wires, clock tree and port
# buffers. The top's own section and those of modules kept apart are told apart by their headers.
proc estimate_sections {text top} {
  set sections [dict create]
  set module $top
  foreach line [split $text "\n"] {
    if {[regexp {^Module (\S+): period} $line -> name]} {
      set module $name
    } elseif {[regexp {^Path from (\S+) to (\S+): .* slack (-?[0-9.]+)$} $line -> from to value]} {
      if {![dict exists $sections $module] || $value < [lindex [dict get $sections $module] 0]} {
        dict set sections $module [list $value $from $to]
      }
    }
  }
  return $sections
}

set sections [estimate_sections [read_text $out/estimate.rpt] $top]
set estimate_slack none
set estimate_start none
set estimate_end none
if {[dict exists $sections $top]} {
  lassign [dict get $sections $top] estimate_slack estimate_start estimate_end
  set estimate_slack [format %.1f $estimate_slack]
}
set module_slack none
set module_name none
set module_start none
set module_end none
dict for {module worst} $sections {
  if {$module ne $top && ($module_slack eq "none" || [lindex $worst 0] < $module_slack)} {
    lassign $worst module_slack module_start module_end
    set module_name $module
  }
}
if {$module_slack ne "none"} {
  set module_slack [format %.1f $module_slack]
}

set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "cells $cells"
puts $summary "registers $registers"
puts $summary "area_um2 $area"
puts $summary "worst_setup_slack_ps [format %.1f $slack]"
puts $summary "total_negative_slack_ps [format %.1f $tns]"
puts $summary "internal_setup_slack_ps $internal_slack"
puts $summary "internal_path_from $internal_start"
puts $summary "internal_path_to $internal_end"
puts $summary "estimate_setup_slack_ps $estimate_slack"
puts $summary "estimate_path_from $estimate_start"
puts $summary "estimate_path_to $estimate_end"
puts $summary "estimate_module_setup_slack_ps $module_slack"
puts $summary "estimate_module $module_name"
puts $summary "estimate_module_path_from $module_start"
puts $summary "estimate_module_path_to $module_end"
puts $summary "worst_path_from $start"
puts $summary "worst_path_to $end"
puts $summary "macros $macro_count"
puts $summary "memory_limit_bits $memory_limit"
puts $summary "parameters [expr {[llength $param_args] ? [join $::env(SYN_PARAMS) ,] : "none"}]"
close $summary

puts "== $top: $cells cells, area $area um2, worst setup slack [format %.1f $slack] ps ($start -> $end), $macro_count macros"
puts "== $top: layout estimate of its own section $estimate_slack ps, worst kept module $module_name $module_slack ps"
