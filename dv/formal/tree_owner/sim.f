+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/common/ang_rr_arb.sv
rtl/tree/ang_tree_owner.sv
dv/formal/tree_owner/tb_tree_owner.sv
