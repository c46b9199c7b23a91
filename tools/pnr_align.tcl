# the virtual clock of the port delays follows the insertion delay of the
# tree, launched at the latest arrival at a register as in the sign-off report
# rather than at the latest of the earliest arrivals
align_virtual_clocks -follow -late_arrivals
