-f rtl/lib.f
dv/unit/lib/tb_clk_div.sv
