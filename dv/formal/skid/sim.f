+incdir+rtl/common
rtl/common/ang_skid.sv
dv/formal/skid/tb_skid.sv
