-f rtl/lib.f
dv/checkers/ool_async_fifo_checker.sv
dv/unit/lib/tb_async_fifo.sv
formal/ool_async_fifo_props.sv
