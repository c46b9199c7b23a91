[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 2

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv ang_tree_pkg.sv fv_tree_lookup_hold.sv ang_tree_pipe_lookup.sv --top fv_tree_lookup_hold
prep -flatten -top fv_tree_lookup_hold
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/tree/ang_tree_pipe_lookup.sv
dv/formal/tree_hold/fv_tree_lookup_hold.sv
