[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv ang_tree_pkg.sv fv_tree_walk_admit.sv ang_tree_walk.sv ang_tree_walk_slot.sv ang_tree_walk_fill.sv --top fv_tree_walk_admit
prep -flatten -top fv_tree_walk_admit
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/tree/ang_tree_walk.sv
rtl/tree/ang_tree_walk_slot.sv
rtl/tree/ang_tree_walk_fill.sv
dv/formal/tree_walk_admit/fv_tree_walk_admit.sv
