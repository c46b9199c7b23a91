-f dv/gls/netlist.f
dv/model/ang_crypto_pkg.sv
dv/model/ang_ref_pkg.sv
+incdir+dv/top
dv/top/ang_tb_if.sv
dv/top/ang_top_tb_pkg.sv
dv/top/tb_top.sv
