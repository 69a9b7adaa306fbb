-I rtl
-f rtl/lib.f
rtl/ool_adc_bridge.v
dv/checkers/ool_adc_bridge_checker.sv
dv/unit/adc_bridge/tb_adc_bridge.sv
