+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/mem/ang_mem_id_pool.sv
dv/formal/id_pool/tb_mem_id_pool.sv
