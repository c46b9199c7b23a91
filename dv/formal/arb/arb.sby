[tasks]
num4 prove
num3 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
num4: read_slang -D ANG_SYNTHESIS -I . fv_rr_arb.sv ang_rr_arb.sv --top fv_rr_arb -G Num=4
cover: read_slang -D ANG_SYNTHESIS -I . fv_rr_arb.sv ang_rr_arb.sv --top fv_rr_arb -G Num=4
num3: read_slang -D ANG_SYNTHESIS -I . fv_rr_arb.sv ang_rr_arb.sv --top fv_rr_arb -G Num=3
prep -top fv_rr_arb

[files]
rtl/common/ang_assert.svh
rtl/common/ang_rr_arb.sv
dv/formal/arb/fv_rr_arb.sv
