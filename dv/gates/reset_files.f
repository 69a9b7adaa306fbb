-f dv/gates/files.f
dv/gates/tb_reset_x.sv
