-f dv/gates/files.f
+define+TB_NETLIST
+define+TB_BRANCHES=2
+incdir+dv/top
dv/top/ool_tb_if.sv
dv/top/ool_tb_pkg.sv
dv/top/ool_tb_adc.sv
dv/top/ool_top_checker.sv
dv/top/ool_tb_ram_hook.sv
dv/top/tb_top.sv
