# laypnr, before the clock tree: the virtual clocks of the port delays take
# the tree's arrival at the registers, and keep it at every later stage
align_virtual_clocks -follow
