`verilator_config

// the package serves both builds and every unit, so each build leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ang_pkg.sv"

// trunc56 keeps the low bytes of a block by definition
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ang_pkg.sv" -match "*value*"

// the assertion macros disable on rst_ni inside clocked properties, which Verilator
// reads as a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*rst_ni*"

// the count range check is constant when the depth is one below a power of two
lint_off -rule CMPCONST -file "*rtl/common/ang_fifo.sv" -match "*count_q*"
