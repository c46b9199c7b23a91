-f rtl/reenc/reenc.f
dv/unit/reenc/tb_ang_reenc.sv
