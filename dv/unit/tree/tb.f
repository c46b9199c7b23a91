-f rtl/common.f
-f rtl/tree/tree.f
dv/model/ang_crypto_pkg.sv
dv/unit/tree/ang_tree_tb_pkg.sv
dv/unit/tree/ang_tree_tb_check_pkg.sv
dv/unit/tree/tb_ang_tree.sv
