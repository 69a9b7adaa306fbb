+incdir+rtl
-f rtl/lib.f
-f dv/models.f
-f rtl/cascade.f
dv/checkers/ool_casc_rx_checker.sv
dv/checkers/ool_casc_buffer_checker.sv
dv/checkers/ool_casc_gate_checker.sv
dv/checkers/ool_casc_accept_checker.sv
dv/checkers/ool_casc_tx_checker.sv
dv/checkers/ool_casc_tx_buffer_checker.sv
dv/unit/cascade/tb_cascade.sv
