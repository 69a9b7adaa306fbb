[tasks]
casc_tx_buffer_bmc

# Bounded to 16 cycles: enough to fill all eight entries and to meet bank
# conflicts with the queue full (a read that ignores the conflict fails at
# cycle 9). Neither the unbounded engine nor a depth of 24 finished within the
# time limit.
[options]
mode bmc
depth 16
timeout 480

[engines]
abc bmc3

[script]
read_slang -D FORMAL -G WIDTH=1 -G DEPTH_LOG2=3 --top ool_casc_tx_buffer ool_casc_tx_buffer.v ool_ram_sp.v ool_fifo_props.sv ool_casc_tx_buffer_props.sv
setundef -anyseq
prep -top ool_casc_tx_buffer

[files]
formal/ool_fifo_props.sv
rtl/ool_casc_tx_buffer.v
rtl/lib/ool_ram_sp.v
formal/ool_casc_tx_buffer_props.sv
