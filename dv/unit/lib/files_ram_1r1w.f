-f rtl/lib.f
-f dv/models.f
dv/unit/lib/tb_ram_1r1w.sv
