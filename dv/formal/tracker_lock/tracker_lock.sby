[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv ang_tracker_pkg.sv fv_tracker_lock.sv ang_tracker_lock.sv --top fv_tracker_lock
prep -top fv_tracker_lock
memory_map
opt -fast

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/tracker/ang_tracker_pkg.sv
rtl/tracker/ang_tracker_lock.sv
dv/formal/tracker_lock/fv_tracker_lock.sv
