`verilator_config

// the package serves both builds and every unit, so each build leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ang_pkg.sv"
