# Design rules of the final layout by OpenROAD

# Read the routed layout as DEF, because OpenROAD cannot read the flow's database
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef [split [string trim [expr {[info exists ::env(ADDITIONAL_LEFS)] ? $::env(ADDITIONAL_LEFS) : ""}]]] {
  if {$lef ne ""} {
    read_lef $lef
  }
}
read_def $::env(RESULTS_DIR)/6_final.def
set_thread_count $::env(NUM_CORES)

# Check and count the violations
set drc_file $::env(REPORTS_DIR)/7_drc_openroad.rpt
file delete -force $drc_file
drt::check_drc -output_file $drc_file
if {![file exists $drc_file]} {
  error "no report $drc_file from the design rule check"
}
set violations 0
set channel [open $drc_file r]
foreach line [split [read $channel] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr violations
  }
}
close $channel
puts "drc_violations $violations"
exit
