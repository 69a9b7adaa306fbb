rtl/ool_host.v
rtl/ool_host_tables.v
rtl/ool_host_period.v
rtl/ool_cmap.v
rtl/ool_rate_div.v
rtl/ool_tps.v
