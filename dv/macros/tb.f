+define+ANG_ASAP7_MACROS
-f rtl/common.f
-f dv/macros/macros.f
dv/macros/tb_ang_ram_macros.sv
