# Timing constraints of ksc_core (ASAP7 units: picoseconds)

set clock_period 2500
set input_max [expr {0.40 * $clock_period}]
set input_min 20
set output_max [expr {0.40 * $clock_period}]
set output_min 20

# Expected insertion delay of the clock tree at the slow corner. Layout of a single unit sets
# KSC_CLOCK_INSERTION to its own, shorter tree.
set clock_insertion 700
if {[info exists ::env(KSC_CLOCK_INSERTION)]} {
  set clock_insertion $::env(KSC_CLOCK_INSERTION)
}

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clk]

# Ports are timed against a virtual clock whose source latency matches the tree inside the core, because
# the registers outside are clocked by a tree of the same depth. Before the tree is built, the core clock
# carries the same latency as an ideal network latency, which layout replaces by the real one. Layout
# reads these constraints once per corner, so the latency follows the tree of the corner being timed.
create_clock -name core_clk_io -period $clock_period
set_clock_uncertainty 50 [get_clocks core_clk_io]
set_clock_latency -source $clock_insertion [get_clocks core_clk_io]
set_clock_latency $clock_insertion [get_clocks core_clk]

# Ports other than the clock and the asynchronous reset
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

# Port budgets. A unit laid out alone gets these too, and on a net between two such units they leave up to
# 450 ps that neither layout times (2,500 - 50 - 1,000 at the driver against 1,000 at the receiver). Only
# synthesis of the whole core bounds those nets, except where a table of syn/budgets replaces these below.
set_input_delay -max $input_max -clock core_clk_io $data_inputs
set_input_delay -min $input_min -clock core_clk_io $data_inputs
set_output_delay -max $output_max -clock core_clk_io [all_outputs]
set_output_delay -min $output_min -clock core_clk_io [all_outputs]

# Reset input. The core's reset asserts asynchronously and is released through the synchronizer and the
# release stages inside the top, whose data inputs are still low when it rises, so its paths from the port
# are not timed. A unit's reset comes from its release stage, so there it is timed like a data input.
set_input_delay -max $input_max -clock core_clk_io [get_ports rst_ni]
set_input_delay -min $input_min -clock core_clk_io [get_ports rst_ni]
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# Port budgets of a sub-module laid out on its own, where syn/budgets holds a table for the design.
# They replace the core's budgets on the ports that join other sub-modules of the same block.
# KSC_PORT_BUDGETS=0 leaves them out, for the netlists from which the tables are generated.
set budget_design ""
foreach name {DESIGN_NAME SYN_TOP} {
  if {$budget_design eq "" && [info exists ::env($name)]} {
    set budget_design $::env($name)
  }
}
if {[info exists ::env(KSC_PORT_BUDGETS)] && $::env(KSC_PORT_BUDGETS) eq "0"} {
  set budget_design ""
}
set budget_dirs [list [file join [file dirname [file normalize [info script]]] budgets]]
foreach name {SDC_FILE SYN_SDC} {
  if {[info exists ::env($name)]} {
    lappend budget_dirs [file join [file dirname [file normalize $::env($name)]] budgets]
  }
}
foreach budget_dir $budget_dirs {
  set budget_file [file join $budget_dir $budget_design.tcl]
  if {$budget_design ne "" && [file exists $budget_file]} {
    source $budget_file
    break
  }
}
