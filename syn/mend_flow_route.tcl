# Mend the flow's detailed routing in its database

read_db $::env(RESULTS_DIR)/5_2_route.odb
set_thread_count $::env(NUM_CORES)

# Mend the routing by the hook that the tools name
if {![info exists ::env(PNR_MEND_ROUTE_TCL)] || $::env(PNR_MEND_ROUTE_TCL) eq ""} {
  error "mend of the routing: no hook in PNR_MEND_ROUTE_TCL"
}
source $::env(PNR_MEND_ROUTE_TCL)

write_db $::env(RESULTS_DIR)/5_2_route.odb
puts "wrote $::env(RESULTS_DIR)/5_2_route.odb"
exit
