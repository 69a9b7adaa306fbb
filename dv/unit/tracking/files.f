+incdir+rtl
rtl/ool_atan.v
rtl/ool_tracking_mult.v
rtl/ool_tracking_edge.v
rtl/ool_tracking_window.v
rtl/ool_tracking_filter.v
rtl/ool_tracking_halfband.v
rtl/ool_tracking.v
dv/checkers/ool_tracking_checker.sv
dv/unit/tracking/tb_tracking.sv
