+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/tree/ang_tree_pkg.sv
rtl/common/ang_rr_arb.sv
rtl/common/ang_ram_1r1w.sv
rtl/tree/ang_tree_pipe_lookup.sv
rtl/tree/ang_tree_exec.sv
rtl/tree/ang_tree_exec_mac.sv
rtl/tree/ang_tree_exec_ctr.sv
rtl/tree/ang_tree_exec_node.sv
rtl/tree/ang_tree_owner.sv
rtl/tree/ang_tree_park.sv
rtl/tree/ang_tree_hold.sv
dv/formal/tree_hold/tb_tree_hold.sv
