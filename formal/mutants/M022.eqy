# Mutant M022 resets the completed-symbol flag to one. Passes start only in
# LOCKED, and the step into TRACK on the way there clears the flag.
# The flag and the pass condition are left unmatched and the global state is
# amended into their readers. The design is read without opt_merge, because a
# state compare shared with other partitions would be cut off from the amended
# state. The submodules are the same on both sides and are read as black boxes.

[gold]
read -sv -I@ROOT@/rtl @ROOT@/rtl/ool_supervisor.v
read_verilog -sv -lib -I@ROOT@/rtl @ROOT@/rtl/ool_supervisor_seq.v @ROOT@/rtl/ool_supervisor_meta.v @ROOT@/rtl/ool_supervisor_branch.v @ROOT@/rtl/ool_supervisor_history.v
hierarchy -top ool_supervisor
proc
opt_clean
flatten
memory_map

[gate]
read -sv -I@COPY@/rtl @COPY@/rtl/ool_supervisor.v
read_verilog -sv -lib -I@COPY@/rtl @COPY@/rtl/ool_supervisor_seq.v @COPY@/rtl/ool_supervisor_meta.v @COPY@/rtl/ool_supervisor_branch.v @COPY@/rtl/ool_supervisor_history.v
hierarchy -top ool_supervisor
proc
opt_clean
flatten
memory_map

[match ool_supervisor]
gold-nomatch have_complete_reg,pass_due
gate-nomatch have_complete_reg,pass_due

[partition ool_supervisor]
amend gstate,gstate_reg

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
