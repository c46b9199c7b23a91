[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 14

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv fv_tracker_rob.sv ang_tracker_rob.sv ang_tracker_alloc.sv ang_tracker_arb.sv ang_ram_1r1w.sv --top fv_tracker_rob
prep -top fv_tracker_rob
memory_map
opt -fast

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/common/ang_ram_1r1w.sv
rtl/tracker/ang_tracker_alloc.sv
rtl/tracker/ang_tracker_arb.sv
rtl/tracker/ang_tracker_rob.sv
dv/formal/tracker_rob/fv_tracker_rob.sv
