# Mutant M004 changes a line of a generate branch that the shipped read latency leaves out

[gold]
read -sv -I@ROOT@/rtl @ROOT@/rtl/ool_delay_line.v @ROOT@/rtl/lib/ool_secded_enc.v @ROOT@/rtl/lib/ool_secded_dec.v @ROOT@/formal/mutants/ool_ram_sp_standin.v
hierarchy -top ool_delay_line -chparam NUM_BRANCHES 1 -chparam FFT_LOG2_MAX 11
prep -top ool_delay_line
flatten
memory_map

[gate]
read -sv -I@COPY@/rtl @COPY@/rtl/ool_delay_line.v @ROOT@/rtl/lib/ool_secded_enc.v @ROOT@/rtl/lib/ool_secded_dec.v @ROOT@/formal/mutants/ool_ram_sp_standin.v
hierarchy -top ool_delay_line -chparam NUM_BRANCHES 1 -chparam FFT_LOG2_MAX 11
prep -top ool_delay_line
flatten
memory_map

[strategy sat]
use sat
depth 3
