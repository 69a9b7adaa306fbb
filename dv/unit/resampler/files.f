-I rtl
rtl/ool_resampler_sine.v
rtl/ool_resampler.v
dv/checkers/ool_resampler_checker.sv
dv/unit/resampler/tb_resampler.sv
