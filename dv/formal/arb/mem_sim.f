+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/common/ang_rr_arb.sv
rtl/mem/ang_mem_arb.sv
dv/formal/arb/tb_mem_arb.sv
