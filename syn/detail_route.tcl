# Detailed routing from a global routing in DEF

# Read the layout and the guides of the global router
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef [split [string trim [expr {[info exists ::env(ADDITIONAL_LEFS)] ? $::env(ADDITIONAL_LEFS) : ""}]]] {
  if {$lef ne ""} {
    read_lef $lef
  }
}
read_def $::env(RESULTS_DIR)/5_1_grt.odb.def
read_guides $::env(RESULTS_DIR)/route.guide
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_thread_count $::env(NUM_CORES)

# Route with the flow's layers, and keep the violation report where the flow keeps its own
puts "detailed routing of $::env(DESIGN_NAME) on $::env(MIN_ROUTING_LAYER) to $::env(MAX_ROUTING_LAYER)"
detailed_route \
  -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt \
  -droute_end_iter 64 \
  -verbose 1

write_def $::env(RESULTS_DIR)/5_2_route.def
exit
