[tasks]
pass_seq_prove

# Two branches. The sink's pause, the pilot history's hold, the period and
# pass_ended are free, and the mode holds through a pass.
[options]
mode prove
depth 3
timeout 480

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . -G NUM_BRANCHES=2 --top ool_pass_seq ool_pass_seq.v ool_pass_seq_checker.sv
setundef -anyseq
prep -top ool_pass_seq

[files]
rtl/ool_defs.vh
rtl/ool_pass_seq.v
dv/checkers/ool_pass_seq_checker.sv
