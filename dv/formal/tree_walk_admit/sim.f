+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/common/ang_ram_1r1w.sv
rtl/mcache/ang_mcache_mshr.sv
rtl/tree/ang_tree_walk_fill.sv
rtl/tree/ang_tree_walk_slot.sv
rtl/tree/ang_tree_walk.sv
dv/formal/tree_walk_admit/tb_tree_walk_admit.sv
