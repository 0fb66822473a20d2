# Port clock that follows the clock tree

# Split the timing into one mode per corner, so that each corner's virtual clock can follow that
# corner's own tree
source [file join [file dirname [file normalize [info script]]] .. syn corner_modes.tcl]

# Give the virtual clock of the port delays the arrival of the tree in every mode, and keep it so in
# every later step, because the unit's neighbours are clocked by a tree of the same depth
align_virtual_clocks -follow
