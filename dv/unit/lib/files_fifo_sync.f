-f rtl/lib.f
-f dv/models.f
dv/checkers/ool_fifo_sync_checker.sv
dv/unit/lib/tb_fifo_sync.sv
formal/ool_fifo_props.sv
formal/ool_fifo_sync_props.sv
