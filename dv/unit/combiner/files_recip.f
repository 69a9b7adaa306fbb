rtl/ool_recip.v
dv/unit/combiner/tb_recip.sv
