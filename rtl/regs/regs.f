rtl/regs/ang_regs_pkg.sv
rtl/regs/ang_regs_count.sv
rtl/regs/ang_regs_keys.sv
rtl/regs/ang_regs_cmd.sv
rtl/regs/ang_regs.sv
