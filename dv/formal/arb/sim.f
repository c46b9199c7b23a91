+incdir+rtl/common
rtl/common/ang_rr_arb.sv
dv/formal/arb/tb_rr_arb.sv
