+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/common/ang_fifo.sv
rtl/common/ang_skid.sv
rtl/common/ang_rr_arb.sv
rtl/front/ang_front_pkg.sv
rtl/front/ang_front_order.sv
rtl/front/ang_front_req.sv
rtl/front/ang_front_split.sv
rtl/front/ang_front_wroute.sv
rtl/front/ang_front_rmerge.sv
rtl/front/ang_front_bmerge.sv
rtl/front/ang_front.sv
