+incdir+rtl
-f rtl/lib.f
rtl/ool_tps.v
dv/checkers/ool_fifo_sync_checker.sv
dv/unit/tps/tb_tps.sv
