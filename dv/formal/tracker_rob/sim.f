+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/common/ang_ram_1r1w.sv
rtl/tracker/ang_tracker_alloc.sv
rtl/tracker/ang_tracker_arb.sv
rtl/tracker/ang_tracker_rob.sv
dv/formal/tracker_rob/tb_tracker_rob.sv
