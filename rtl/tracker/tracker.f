+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/common/ang_fifo.sv
rtl/common/ang_skid.sv
rtl/common/ang_rr_arb.sv
rtl/common/ang_ram_1r1w.sv
rtl/tracker/ang_tracker_pkg.sv
rtl/tracker/ang_tracker_alloc.sv
rtl/tracker/ang_tracker_arb.sv
rtl/tracker/ang_tracker_age.sv
rtl/tracker/ang_tracker_select.sv
rtl/tracker/ang_tracker_pick.sv
rtl/tracker/ang_tracker_lock.sv
rtl/tracker/ang_tracker_border.sv
rtl/tracker/ang_tracker_rob.sv
rtl/tracker/ang_tracker_lanes.sv
rtl/tracker/ang_tracker_ctr.sv
rtl/tracker/ang_tracker_entry_step.sv
rtl/tracker/ang_tracker_entry_next.sv
rtl/tracker/ang_tracker_entry.sv
rtl/tracker/ang_tracker_requests.sv
rtl/tracker/ang_tracker_launch.sv
rtl/tracker/ang_tracker_ops.sv
rtl/tracker/ang_tracker_tag.sv
rtl/tracker/ang_tracker_sweep_store.sv
rtl/tracker/ang_tracker_crypto.sv
rtl/tracker/ang_tracker_intake.sv
rtl/tracker/ang_tracker_resp.sv
rtl/tracker/ang_tracker.sv
