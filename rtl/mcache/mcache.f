rtl/tree/ang_tree_pkg.sv
rtl/mcache/ang_mcache_bank.sv
rtl/mcache/ang_mcache_tree_state.sv
rtl/mcache/ang_mcache_mac_state.sv
rtl/mcache/ang_mcache_mshr.sv
rtl/mcache/ang_mcache_fwb.sv
rtl/mcache/ang_mcache.sv
