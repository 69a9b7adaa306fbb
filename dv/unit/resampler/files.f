-I rtl
rtl/ool_resampler_sine_low.v
rtl/ool_resampler_sine_high.v
rtl/ool_resampler_sine.v
rtl/ool_resampler_farrow.v
rtl/ool_resampler_halfband.v
rtl/ool_resampler.v
dv/checkers/ool_resampler_checker.sv
dv/checkers/ool_resampler_farrow_checker.sv
dv/unit/resampler/tb_resampler.sv
