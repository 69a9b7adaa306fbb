+incdir+rtl
rtl/ool_atan.v
dv/unit/tracking/tb_atan.sv
