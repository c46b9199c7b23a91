+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/mac/ang_mac.sv
