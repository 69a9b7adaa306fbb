-f rtl/lib.f
dv/checkers/ool_secded_checker.sv
dv/unit/lib/tb_secded.sv
