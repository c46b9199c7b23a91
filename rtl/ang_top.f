-f rtl/common.f
rtl/mac/ang_mac.sv
rtl/mem/ang_mem_arb.sv
rtl/mem/ang_mem_id_pool.sv
rtl/mem/ang_mem_rsp_queue.sv
rtl/mem/ang_mem.sv
rtl/top/ang_top.sv
