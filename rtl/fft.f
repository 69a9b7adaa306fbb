rtl/ool_fft.v
rtl/ool_fft_bf.v
rtl/ool_fft_delay.v
rtl/ool_fft_twiddle.v
rtl/ool_fft_twiddle_rom.v
