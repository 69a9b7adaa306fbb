+incdir+rtl
-f rtl/lib.f
-f dv/models.f
rtl/ool_recip.v
rtl/ool_combiner.v
rtl/ool_combiner_terms.v
rtl/ool_combiner_block.v
rtl/ool_combiner_cell.v
dv/checkers/ool_combiner_checker.sv
dv/unit/combiner/tb_combiner_reset.sv
