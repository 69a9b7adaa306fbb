rtl/lib/ool_sync2.v
rtl/lib/ool_rst_sync.v
rtl/lib/ool_clk_div.v
rtl/lib/ool_secded_enc.v
rtl/lib/ool_secded_dec.v
rtl/lib/ool_ram_sp.v
rtl/lib/ool_ram_1r1w.v
rtl/lib/ool_fifo_sync.v
rtl/lib/ool_async_fifo.v
rtl/ool_atan.v
