+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/common/ang_ram_1r1w.sv
rtl/mcache/ang_mcache_mshr.sv
dv/formal/mcache_mshr/tb_mcache_mshr.sv
