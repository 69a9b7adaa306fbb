[tasks]
fifo_sync_prove

[options]
mode prove
timeout 480

[engines]
abc pdr

[script]
read_slang -D FORMAL -G WIDTH=4 -G DEPTH_LOG2=2 --top ool_fifo_sync ool_fifo_sync.v ool_fifo_props.sv ool_fifo_sync_props.sv
setundef -anyseq
prep -top ool_fifo_sync

[files]
formal/ool_fifo_props.sv
rtl/lib/ool_fifo_sync.v
formal/ool_fifo_sync_props.sv
