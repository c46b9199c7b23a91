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
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv ang_tree_pkg.sv fv_mcache_mshr.sv ang_mcache_mshr.sv ang_ram_1r1w.sv --top fv_mcache_mshr
prep -top fv_mcache_mshr
memory_map
opt -fast

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/common/ang_ram_1r1w.sv
rtl/mcache/ang_mcache_mshr.sv
dv/formal/mcache_mshr/fv_mcache_mshr.sv
