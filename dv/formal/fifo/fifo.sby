[tasks]
depth4 prove
depth3 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang -D ANG_SYNTHESIS -I . fv_fifo.sv fv_queue_watch.sv ang_fifo.sv --top fv_fifo -G Depth=3
depth4: read_slang -D ANG_SYNTHESIS -I . fv_fifo.sv fv_queue_watch.sv ang_fifo.sv --top fv_fifo -G Depth=4
cover: read_slang -D ANG_SYNTHESIS -I . fv_fifo.sv fv_queue_watch.sv ang_fifo.sv --top fv_fifo -G Depth=4
prep -top fv_fifo

[files]
rtl/common/ang_assert.svh
rtl/common/ang_fifo.sv
dv/formal/fifo/fv_fifo.sv
dv/formal/common/fv_queue_watch.sv
