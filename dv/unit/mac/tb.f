-f rtl/mac/mac.f
dv/model/ang_crypto_pkg.sv
dv/unit/mac/tb_ang_mac.sv
