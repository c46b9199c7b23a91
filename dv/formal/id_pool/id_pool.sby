[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv fv_mem_id_pool.sv ang_mem_id_pool.sv --top fv_mem_id_pool
prep -top fv_mem_id_pool

[files]
rtl/common/ang_assert.svh
rtl/pkg/ang_pkg.sv
rtl/mem/ang_mem_id_pool.sv
dv/formal/id_pool/fv_mem_id_pool.sv
