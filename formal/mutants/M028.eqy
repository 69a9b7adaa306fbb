# Mutant M028 resets the master's next symbol index to all ones. The index is
# read only while the offset is valid, and the release that sets the offset
# writes the index in the same cycle.
# The index and the differences formed from it are left unmatched and the
# offset flag is amended into their readers, so that one partition holds the
# invariant for property-directed reachability.

[gold]
read -sv -I@ROOT@/rtl @ROOT@/rtl/ool_casc_rx_buffer.v @ROOT@/formal/mutants/ool_ram_sp_standin.v
chparam -set FFT_LOG2_MAX 11 ool_casc_rx_buffer
hierarchy -top ool_casc_rx_buffer
prep -top ool_casc_rx_buffer
flatten
memory_map

[gate]
read -sv -I@COPY@/rtl @COPY@/rtl/ool_casc_rx_buffer.v @ROOT@/formal/mutants/ool_ram_sp_standin.v
chparam -set FFT_LOG2_MAX 11 ool_casc_rx_buffer
hierarchy -top ool_casc_rx_buffer
prep -top ool_casc_rx_buffer
flatten
memory_map

[match ool_casc_rx_buffer]
gold-nomatch next_reg,seg_ahead,copy_ahead
gate-nomatch next_reg,seg_ahead,copy_ahead

[partition ool_casc_rx_buffer]
amend offset_valid_reg

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
