[tasks]
num4 prove
num3 prove
cover
mem prove
mem_cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
mem_cover: mode cover
mem_cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices
mem_cover: smtbmc yices

[script]
num4: read_slang -D ANG_SYNTHESIS -I . fv_rr_arb.sv ang_rr_arb.sv --top fv_rr_arb -G Num=4
cover: read_slang -D ANG_SYNTHESIS -I . fv_rr_arb.sv ang_rr_arb.sv --top fv_rr_arb -G Num=4
num3: read_slang -D ANG_SYNTHESIS -I . fv_rr_arb.sv ang_rr_arb.sv --top fv_rr_arb -G Num=3
num3: prep -top fv_rr_arb
num4: prep -top fv_rr_arb
cover: prep -top fv_rr_arb
mem: read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv fv_mem_arb.sv ang_mem_arb.sv ang_rr_arb.sv --top fv_mem_arb
mem_cover: read_slang -D ANG_SYNTHESIS -I . ang_pkg.sv fv_mem_arb.sv ang_mem_arb.sv ang_rr_arb.sv --top fv_mem_arb
mem: prep -top fv_mem_arb
mem_cover: prep -top fv_mem_arb

[files]
rtl/common/ang_assert.svh
rtl/common/ang_rr_arb.sv
rtl/pkg/ang_pkg.sv
rtl/mem/ang_mem_arb.sv
dv/formal/arb/fv_rr_arb.sv
dv/formal/arb/fv_mem_arb.sv
