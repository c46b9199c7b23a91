# constraints of the whole top in synthesis: those of the block, and rst_ni
# kept free of buffers. with about 57,000 reset pins gatesyn put one BUFx8
# between rst_ni and all of them, whose load then failed every reset check,
# while layout builds the reset tree as it builds the clock tree
source syn/ang.sdc
set_dont_touch [get_nets rst_ni]
