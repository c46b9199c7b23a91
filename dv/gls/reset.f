-f dv/gls/netlist.f
dv/gls/tb_gls_reset.sv
