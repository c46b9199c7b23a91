# the virtual clock of the port delays follows the insertion delay of the tree
align_virtual_clocks -follow
