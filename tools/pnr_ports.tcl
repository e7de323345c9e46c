# Flow hook before floorplanning: the virtual clock of the port delays follows the clock tree
# laypnr keeps -follow in the database, so every later step times the ports against the tree's
# arrival at our registers, as a chip whose tree is balanced across the block would.
align_virtual_clocks -follow
