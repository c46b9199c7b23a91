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
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv ang_tree_pkg.sv fv_tree_park_hold.sv ang_tree_owner.sv ang_tree_park.sv ang_rr_arb.sv ang_ram_1r1w.sv --top fv_tree_park_hold
prep -flatten -top fv_tree_park_hold
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/common/ang_rr_arb.sv
rtl/common/ang_ram_1r1w.sv
rtl/tree/ang_tree_owner.sv
rtl/tree/ang_tree_park.sv
dv/formal/tree_hold/fv_tree_park_hold.sv
