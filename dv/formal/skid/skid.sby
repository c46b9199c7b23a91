[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D ANG_SYNTHESIS -I . fv_skid.sv fv_queue_watch.sv ang_skid.sv --top fv_skid
prep -top fv_skid

[files]
rtl/common/ang_assert.svh
rtl/common/ang_skid.sv
dv/formal/skid/fv_skid.sv
dv/formal/common/fv_queue_watch.sv
