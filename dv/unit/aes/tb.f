-f rtl/aes/aes.f
dv/model/ang_crypto_pkg.sv
dv/unit/aes/ang_aes_tb_pkg.sv
dv/unit/aes/tb_ang_aes.sv
