-Irtl
-f rtl/lib.f
-f rtl/acq.f
dv/models/fakeram7_2048x39.v
dv/models/fakeram7_256x32.v
dv/checkers/ool_acquisition_checker.sv
dv/unit/acq/tb_acq.sv
