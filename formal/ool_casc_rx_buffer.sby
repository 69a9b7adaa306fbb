[tasks]
casc_accept_prove
casc_read_zero

# The 2K build, so a slot holds 1,705 carriers. The slot RAMs keep one watched
# word each and the staging data are free, because acceptance never looks at
# the data. Segments, releases, flushes and the period are free inputs.
[options]
mode prove
timeout 480

[engines]
abc pdr

[script]
casc_accept_prove: read_slang -D FORMAL -I . -G FFT_LOG2_MAX=11 --top ool_casc_rx_buffer ool_ram_sp_watch.sv ool_casc_rx_buffer.v ool_casc_accept_checker.sv
casc_read_zero: read_slang -D FORMAL -D READ_ZERO_PROOF -I . -G FFT_LOG2_MAX=11 --top ool_casc_rx_buffer ool_ram_sp_watch.sv ool_casc_rx_buffer.v ool_casc_accept_checker.sv
setundef -anyseq
prep -top ool_casc_rx_buffer

[files]
rtl/ool_defs.vh
rtl/ool_casc_rx_buffer.v
formal/ool_ram_sp_watch.sv
dv/checkers/ool_casc_accept_checker.sv
