rtl/ool_capture_train.v
rtl/ool_capture.v
rtl/ool_adc_bridge.v
rtl/ool_resampler_sine_low.v
rtl/ool_resampler_sine_high.v
rtl/ool_resampler_sine.v
rtl/ool_resampler_farrow.v
rtl/ool_resampler_halfband.v
rtl/ool_resampler.v
rtl/ool_symbol_buffer.v
