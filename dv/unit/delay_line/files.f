+incdir+rtl
-f rtl/lib.f
-f dv/models.f
rtl/ool_delay_line.v
dv/checkers/ool_delay_line_checker.sv
dv/unit/delay_line/tb_delay_line.sv
