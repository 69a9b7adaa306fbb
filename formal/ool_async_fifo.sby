[tasks]
async_fifo_prove
async_fifo_order

[options]
multiclock on
async_fifo_prove: mode prove
async_fifo_order: mode bmc
async_fifo_order: depth 28
timeout 480

[engines]
async_fifo_prove: abc pdr
async_fifo_order: smtbmc yices

[script]
async_fifo_prove: read_slang -D FORMAL -G WIDTH=4 -G DEPTH_LOG2=2 --top ool_async_fifo ool_sync2.v ool_rst_sync.v ool_async_fifo.v ool_async_fifo_props.sv
async_fifo_order: read_slang -D FORMAL -D ORDER_PROOF -G WIDTH=4 -G DEPTH_LOG2=2 --top ool_async_fifo ool_sync2.v ool_rst_sync.v ool_async_fifo.v ool_async_fifo_props.sv
setundef -anyseq
prep -top ool_async_fifo

[files]
rtl/lib/ool_sync2.v
rtl/lib/ool_rst_sync.v
rtl/lib/ool_async_fifo.v
formal/ool_async_fifo_props.sv
