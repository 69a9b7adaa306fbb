# Mutant M026 turns a clamp's < into <=, which gives the same value at the boundary.
# The residual factor module is the same on both sides and is read as a black box.

[gold]
read -sv -I@ROOT@/rtl @ROOT@/rtl/ool_noise_est.v @ROOT@/rtl/ool_split_acc.v
read_verilog -sv -lib -I@ROOT@/rtl @ROOT@/rtl/ool_noise_factor.v
prep -top ool_noise_est
flatten
memory_map

[gate]
read -sv -I@COPY@/rtl @COPY@/rtl/ool_noise_est.v @COPY@/rtl/ool_split_acc.v
read_verilog -sv -lib -I@COPY@/rtl @COPY@/rtl/ool_noise_factor.v
prep -top ool_noise_est
flatten
memory_map

[strategy sat]
use sat
depth 3
