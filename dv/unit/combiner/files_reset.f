+incdir+rtl
-f rtl/lib.f
-f dv/models.f
rtl/ool_recip.v
rtl/ool_combiner.v
dv/checkers/ool_combiner_checker.sv
dv/unit/combiner/tb_combiner_reset.sv
