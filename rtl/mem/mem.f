+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/common/ang_fifo.sv
rtl/common/ang_skid.sv
rtl/common/ang_rr_arb.sv
rtl/mem/ang_mem_arb.sv
rtl/mem/ang_mem_id_pool.sv
rtl/mem/ang_mem_rsp_queue.sv
rtl/mem/ang_mem_ar_slice.sv
rtl/mem/ang_mem.sv
