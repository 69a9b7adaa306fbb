-Irtl
-f rtl/lib.f
-f rtl/fft.f
-f dv/models.f
dv/checkers/ool_fft_checker.sv
dv/unit/fft/tb_fft.sv
