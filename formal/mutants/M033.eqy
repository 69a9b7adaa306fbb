# Mutant M033 sets a slot's candidate bit at its unlock instead of clearing it.
# The unlock empties the slot, the bit is read only for a complete slot, and a
# slot leaves EMPTY only by a new segment or a finished copy, which both write
# the bit.
# The bit and the nets formed from it are left unmatched, and the gate output
# and both slot states are proved as one partition, so that property-directed
# reachability sees the bit and the slot state together.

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
gold-nomatch slot_candidate_reg,expire,query_match,query_done,decide,outcome,seg_restart,seg_slot_state,seg_held
gate-nomatch slot_candidate_reg,expire,query_match,query_done,decide,outcome,seg_restart,seg_slot_state,seg_held

[partition ool_casc_rx_buffer]
name slots have
name slots slot_state_reg*

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
