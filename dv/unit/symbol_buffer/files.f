-I rtl
-f rtl/lib.f
-f dv/models.f
rtl/ool_symbol_buffer.v
dv/checkers/ool_symbol_buffer_checker.sv
dv/unit/symbol_buffer/tb_symbol_buffer.sv
