-I rtl
rtl/ool_capture_train.v
rtl/ool_capture.v
dv/checkers/ool_capture_checker.sv
dv/unit/capture/tb_capture.sv
