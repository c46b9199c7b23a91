+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/common/ang_fifo.sv
rtl/common/ang_skid.sv
rtl/common/ang_rr_arb.sv
rtl/common/ang_ram_1r1w.sv
rtl/common/ang_ram_1rw.sv
