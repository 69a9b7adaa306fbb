+incdir+rtl
-f rtl/lib.f
-f dv/models.f
rtl/ool_cordic.v
rtl/ool_split_acc.v
rtl/ool_conj_products.v
rtl/ool_cell_router.v
rtl/ool_router_products.v
dv/checkers/ool_cell_router_checker.sv
dv/unit/router/tb_router_lists.sv
