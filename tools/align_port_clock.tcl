# Port clock that follows the clock tree

# Give the virtual clock of the port delays the arrival of the tree at each corner, and keep it so in
# every later step, because the unit's neighbours are clocked by a tree of the same depth.
align_virtual_clocks -follow
