+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/front/ang_front_pkg.sv
rtl/front/ang_front_order.sv
dv/formal/front_order/tb_front_order.sv
