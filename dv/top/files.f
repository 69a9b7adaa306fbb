-f rtl/ool_top.f
-f dv/models.f
+incdir+dv/top
dv/top/ool_tb_if.sv
dv/top/ool_tb_pkg.sv
dv/top/ool_tb_adc.sv
dv/top/ool_top_checker.sv
dv/top/ool_top_cover.sv
dv/top/ool_tb_ram_hook.sv
dv/top/tb_top.sv
