rtl/ool_delay_line.v
rtl/ool_combiner.v
rtl/ool_recip.v
rtl/ool_output.v
