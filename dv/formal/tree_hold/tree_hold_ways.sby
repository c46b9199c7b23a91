[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv ang_tree_pkg.sv fv_tree_hold_ways.sv ang_tree_hold.sv --top fv_tree_hold_ways
prep -flatten -top fv_tree_hold_ways
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/tree/ang_tree_hold.sv
dv/formal/tree_hold/fv_tree_hold_ways.sv
