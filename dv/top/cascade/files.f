-f rtl/ool_top.f
-f dv/models.f
dv/top/ool_tb_if.sv
dv/top/ool_tb_pkg.sv
dv/top/ool_tb_adc.sv
dv/top/ool_top_cover.sv
dv/top/cascade/ool_tb_casc_pkg.sv
dv/top/cascade/ool_tb_casc_link.sv
dv/top/cascade/ool_tb_casc_checker.sv
dv/top/cascade/tb_cascade_top.sv
