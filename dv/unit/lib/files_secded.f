-f rtl/lib.f
dv/checkers/ool_secded_checker.sv
dv/unit/lib/tb_secded.sv
formal/ool_secded_props.sv
