# Routed DEF back into the flow's database

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef [split [string trim [expr {[info exists ::env(ADDITIONAL_LEFS)] ? $::env(ADDITIONAL_LEFS) : ""}]]] {
  if {$lef ne ""} {
    read_lef $lef
  }
}
read_def $::env(RESULTS_DIR)/5_2_route.def
write_db $::env(RESULTS_DIR)/5_2_route.odb
puts "wrote $::env(RESULTS_DIR)/5_2_route.odb"
exit
