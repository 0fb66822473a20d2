# Mend the detailed routing

# OpenROAD's router leaves the minimum area of a polygon that touches a pin unchecked, so a short stub at
# a macro pin stays under it. finish_route mends such markers where they are and leaves the rest alone.
# The same steps mend the few markers that laypnr's own detailed routing leaves at macro pins.
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set markers_left [finish_route -verbose]
puts "route markers left after finish_route: $markers_left"

# Route again the nets that keep a marker. The router does not move wires read from a file unless it
# must, so their wires are taken out first.
if {$markers_left > 0} {
  set report $::env(REPORTS_DIR)/5_2_mend_drc.rpt
  drt::check_drc -output_file $report
  set channel [open $report r]
  set names {}
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^\s*srcs:(.*)$} $line -> sources]} {
      foreach source $sources {
        if {[string match net:* $source]} {
          lappend names [string range $source 4 end]
        }
      }
    }
  }
  close $channel
  set block [ord::get_db_block]
  foreach name [lsort -unique $names] {
    set net [$block findNet $name]
    if {$net eq "NULL" || [$net isSpecial] || [$net getSigType] in {POWER GROUND} || [$net getWire] eq "NULL"} {
      puts "net $name keeps its wires"
      continue
    }
    puts "net $name is routed again"
    odb::dbWire_destroy [$net getWire]
  }
  detailed_route -no_timing -skip_antennas -verbose 1
  set markers_left [finish_route -verbose]
}
puts "route markers left after mending: $markers_left"
