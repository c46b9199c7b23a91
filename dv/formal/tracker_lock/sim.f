+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/tracker/ang_tracker_pkg.sv
rtl/tracker/ang_tracker_lock.sv
dv/formal/tracker_lock/tb_tracker_lock.sv
