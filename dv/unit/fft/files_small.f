-f dv/unit/fft/files.f
dv/unit/fft/tb_fft_small.sv
