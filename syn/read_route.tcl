# Routed DEF back into the flow's database

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef [split [string trim [expr {[info exists ::env(ADDITIONAL_LEFS)] ? $::env(ADDITIONAL_LEFS) : ""}]]] {
  if {$lef ne ""} {
    read_lef $lef
  }
}
read_def $::env(RESULTS_DIR)/5_2_route.def

# Mend the routing by the hook that the tools name
if {[info exists ::env(PNR_MEND_ROUTE_TCL)] && $::env(PNR_MEND_ROUTE_TCL) ne ""} {
  source $::env(PNR_MEND_ROUTE_TCL)
}
write_db $::env(RESULTS_DIR)/5_2_route.odb
puts "wrote $::env(RESULTS_DIR)/5_2_route.odb"
exit
