-f rtl/common.f
-f rtl/tree/tree.f
dv/unit/tree/smoke/tb_tree_smoke.sv
