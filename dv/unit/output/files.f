+incdir+rtl
-f rtl/lib.f
-f dv/models.f
rtl/ool_output.v
dv/checkers/ool_output_checker.sv
dv/unit/output/tb_output.sv
formal/ool_output_props.sv
