+incdir+rtl/common
rtl/common/ang_fifo.sv
dv/formal/fifo/tb_fifo.sv
