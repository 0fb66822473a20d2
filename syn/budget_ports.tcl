# Port timing of one unit netlist for the port budgets

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "budget: $name is not set"
  }
  return $::env($name)
}

set top [setting BUDGET_TOP]
set out [setting BUDGET_OUT]
set period [setting BUDGET_PERIOD]
set uncertainty [setting BUDGET_UNCERTAINTY]

# Read the slow corner cells and the netlist
foreach lib [setting BUDGET_LIBS] {
  read_liberty $lib
}
read_verilog [setting BUDGET_NETLIST]
link_design $top

# Time registers by the ideal clock, and ports by virtual clocks of their own, so that a search
# by clock separates register paths from port-to-port paths
create_clock -name core_clk -period $period [get_ports clk_i]
create_clock -name port_in -period $period
create_clock -name port_out -period $period
set_clock_uncertainty $uncertainty [all_clocks]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay 0 -clock port_in $data_inputs
set_output_delay 0 -clock port_out [all_outputs]

# Strip the bit select, so each bus is reported once
proc port_of {name} {
  regsub {\[[0-9]+\]$} $name {} base
  return $base
}

# Worst slack of each bus among path ends
proc worst_by_bus {path_ends side} {
  set worst [dict create]
  foreach path_end $path_ends {
    set pin [get_property $path_end $side]
    set bus [port_of [get_full_name $pin]]
    set slack [get_property $path_end slack]
    if {![dict exists $worst $bus] || $slack < [dict get $worst $bus]} {
      dict set worst $bus $slack
    }
  }
  return $worst
}

set report [open $out w]
puts $report "unit $top period $period uncertainty $uncertainty"

# Register to output port
set ends [find_timing_paths -from [get_clocks core_clk] -to [all_outputs] -group_path_count 100000 \
  -endpoint_path_count 1]
dict for {bus slack} [worst_by_bus $ends endpoint] {
  puts $report "out $bus $slack"
}

# Input port to register, and input port to output port
set buses [dict create]
foreach port $data_inputs {
  dict lappend buses [port_of [get_full_name $port]] $port
}
dict for {bus ports} $buses {
  set ends [find_timing_paths -from $ports -to [get_clocks core_clk] -group_path_count 1]
  if {[llength $ends] > 0} {
    puts $report "in $bus [get_property [lindex $ends 0] slack]"
  }
  set ends [find_timing_paths -from $ports -to [all_outputs] -group_path_count 100000 \
    -endpoint_path_count 1]
  dict for {output slack} [worst_by_bus $ends endpoint] {
    puts $report "thru $bus $output $slack"
  }
}
puts $report "end"
close $report
puts "budget: port timing of $top written to $out"
