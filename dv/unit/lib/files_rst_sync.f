-f rtl/lib.f
dv/unit/lib/tb_rst_sync.sv
