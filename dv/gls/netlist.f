+incdir+rtl/common
rtl/pkg/ang_pkg.sv
-f dv/macros/macros.f
dv/gls/ang_top.sv
