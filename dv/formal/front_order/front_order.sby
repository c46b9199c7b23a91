[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv ang_front_pkg.sv fv_front_order.sv ang_front_order.sv --top fv_front_order
prep -top fv_front_order
memory_map
opt -fast

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/front/ang_front_pkg.sv
rtl/front/ang_front_order.sv
dv/formal/front_order/fv_front_order.sv
