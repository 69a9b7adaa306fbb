+incdir+rtl
-f rtl/lib.f
-f dv/models.f
-f rtl/chan_est.f
dv/checkers/ool_fifo_sync_checker.sv
dv/checkers/ool_chan_est_checker.sv
dv/checkers/ool_cell_router_checker.sv
dv/checkers/ool_pass_seq_checker.sv
dv/checkers/ool_fir_checker.sv
dv/unit/chan_est/tb_chan_est.sv
