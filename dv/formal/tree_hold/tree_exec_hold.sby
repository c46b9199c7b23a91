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
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv ang_tree_pkg.sv fv_tree_exec_hold.sv ang_tree_exec.sv ang_tree_exec_mac.sv ang_tree_exec_ctr.sv ang_tree_exec_node.sv --top fv_tree_exec_hold
prep -flatten -top fv_tree_exec_hold
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/tree/ang_tree_exec.sv
rtl/tree/ang_tree_exec_mac.sv
rtl/tree/ang_tree_exec_ctr.sv
rtl/tree/ang_tree_exec_node.sv
dv/formal/tree_hold/fv_tree_exec_hold.sv
