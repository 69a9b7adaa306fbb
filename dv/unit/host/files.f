+incdir+rtl
-f rtl/lib.f
-f rtl/host.f
-f dv/models.f
dv/checkers/ool_apb_checker.sv
dv/unit/host/tb_host.sv
