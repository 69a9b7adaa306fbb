[tasks]
delay_line_prove

# Two branches of the 2K build. Each slot RAM keeps one freely chosen word, so
# the proof covers every address of every slot. The checker's helper
# assertions tie its slot owners to the unit's and place the followed cell in
# every stage, so induction closes at depth 2. abc pdr did not finish within
# the time limit.
[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . -G NUM_BRANCHES=2 -G FFT_LOG2_MAX=11 --top ool_delay_line ool_secded_enc.v ool_secded_dec.v ool_ram_sp_watch.sv ool_delay_line.v ool_delay_line_checker.sv ool_delay_line_bind.sv
setundef -anyseq
prep -top ool_delay_line
# Reads past the sixteenth RAM give free data, not x
techmap t:$shiftx
setundef -anyseq

[files]
rtl/ool_defs.vh
rtl/lib/ool_secded_enc.v
rtl/lib/ool_secded_dec.v
rtl/ool_delay_line.v
formal/ool_ram_sp_watch.sv
dv/checkers/ool_delay_line_checker.sv
formal/ool_delay_line_bind.sv
