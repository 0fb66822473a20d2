# Combinational paths from input to output ports of one unit netlist

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "boundary: $name is not set"
  }
  return $::env($name)
}

set top [setting BOUNDARY_TOP]
set netlist [setting BOUNDARY_NETLIST]
set out [setting BOUNDARY_OUT]

# Read the slow corner cells and the netlist
foreach lib [setting BOUNDARY_LIBS] {
  read_liberty $lib
}
read_verilog $netlist
link_design $top

# Strip the bit select, so each bus is reported once
proc port_of {name} {
  regsub {\[[0-9]+\]$} $name {} base
  return $base
}

set inputs [dict create]
foreach port [get_ports -filter "direction == input" *] {
  dict set inputs [get_full_name $port] 1
}

# Walk back from every output bit, stopping at register clock pins and input ports
set pairs [dict create]
set output_bits 0
foreach port [get_ports -filter "direction == output" *] {
  incr output_bits
  set output [get_full_name $port]
  foreach start [get_fanin -to $port -flat -startpoints_only] {
    set name [get_full_name $start]
    if {![dict exists $inputs $name]} {
      continue
    }
    dict lappend pairs "[port_of $name] [port_of $output]" "$name $output"
  }
}

# One line per input and output bus, with its bit pairs counted
set report [open $out w]
puts $report "unit $top"
puts $report "ports [dict size $inputs] in [llength [get_ports -filter {direction == output} *]] out"
dict for {pair bits} $pairs {
  lassign $pair input output
  puts $report "path $input $output [llength $bits] [lindex $bits 0]"
}
puts $report "end [dict size $pairs] paths over $output_bits output bits"
close $report
puts "boundary: $top, [dict size $pairs] paths from input to output ports"
