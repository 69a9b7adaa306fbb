+incdir+rtl
rtl/ool_fft_twiddle_rom.v
dv/unit/fft/tb_fft_twiddle_rom.sv
