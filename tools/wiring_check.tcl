# Opens in the routing

# List every fault of the wiring by metal alone. A net whose metal does not reach all of its pins is
# listed as Open. Dead ends, rings and joints are stray or redundant metal that leaves no pin unconnected
# by itself, so they are counted but are no opens.
set wiring_fault_count [tee -quiet -variable wiring_text {check_wiring -verbose}]

# Sort the listed faults by kind and keep the nets that are open
set wiring_fault_kinds [dict create]
set wiring_open_nets {}
set listed 0
foreach line [split $wiring_text "\n"] {
  if {[regexp {^(\w+) (\S+) (\S+) \(([-0-9.]+), ([-0-9.]+)\)$} $line -> kind net]} {
    incr listed
    dict incr wiring_fault_kinds $kind
    if {$kind eq "Open"} {
      lappend wiring_open_nets $net
    }
  }
}
set wiring_open_nets [lsort -unique $wiring_open_nets]

# Stop when the list does not account for the count, because a fault of an unknown form could be an open
if {![string is integer -strict $wiring_fault_count] || $listed != $wiring_fault_count} {
  error "wiring check: $listed faults listed of a count of '$wiring_fault_count'"
}

foreach net $wiring_open_nets {
  puts "open net $net"
}
puts "wiring faults $wiring_fault_count ($wiring_fault_kinds), [llength $wiring_open_nets] open nets"
