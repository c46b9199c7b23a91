+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/common/ang_rr_arb.sv
rtl/reenc/ang_reenc.sv
