+incdir+rtl/common
rtl/pkg/ang_pkg.sv
rtl/common/ang_ram_1r1w.sv
rtl/aes/ang_aes_sbox.sv
rtl/aes/ang_aes_round.sv
rtl/aes/ang_aes_key_step.sv
rtl/aes/ang_aes_pipeline.sv
rtl/aes/ang_aes_keys.sv
rtl/aes/ang_aes.sv
