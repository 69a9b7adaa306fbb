-f rtl/ool_top.f
-f dv/models.f
dv/checkers/ool_delay_line_checker.sv
dv/checkers/ool_combiner_checker.sv
dv/checkers/ool_casc_gate_checker.sv
dv/checkers/ool_casc_accept_checker.sv
dv/checkers/ool_pass_seq_checker.sv
dv/checkers/ool_cell_path_checker.sv
+incdir+dv/top
dv/top/ool_tb_if.sv
dv/top/ool_tb_pkg.sv
dv/top/ool_tb_adc.sv
dv/top/ool_top_checker.sv
dv/top/ool_top_cover.sv
dv/top/ool_tb_ram_hook.sv
dv/top/tb_top.sv
