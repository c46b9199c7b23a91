rtl/err/ang_err.sv
