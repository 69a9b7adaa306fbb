[tasks]
output_prove
output_order
output_closing

[options]
output_prove: mode prove
output_order: mode bmc
output_order: depth 16
output_closing: mode prove
timeout 1800

[engines]
output_prove: abc pdr
output_order: smtbmc yices
output_closing: abc pdr

[script]
output_prove: read_slang -D FORMAL -I . --top ool_output ool_fifo_sync.v ool_ram_1r1w_watch.sv ool_output.v ool_output_props.sv
output_order: read_slang -D FORMAL -D ORDER_PROOF -I . --top ool_output ool_fifo_sync.v ool_ram_1r1w_watch.sv ool_output.v ool_output_props.sv
output_closing: read_slang -D FORMAL -D CLOSING_ALWAYS -I . --top ool_output ool_fifo_sync.v ool_ram_1r1w_watch.sv ool_output.v ool_output_props.sv
setundef -anyseq
prep -top ool_output

[files]
rtl/ool_defs.vh
rtl/lib/ool_fifo_sync.v
rtl/ool_output.v
formal/ool_ram_1r1w_watch.sv
formal/ool_output_props.sv
