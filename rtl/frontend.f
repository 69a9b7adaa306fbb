rtl/ool_capture.v
rtl/ool_adc_bridge.v
rtl/ool_resampler_sine.v
rtl/ool_resampler.v
rtl/ool_symbol_buffer.v
