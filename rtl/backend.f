rtl/ool_delay_line.v
rtl/ool_combiner.v
rtl/ool_combiner_terms.v
rtl/ool_combiner_block.v
rtl/ool_combiner_cell.v
rtl/ool_recip.v
rtl/ool_output.v
