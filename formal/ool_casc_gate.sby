[tasks]
casc_gate_prove

# The receiver's have and the estimator's ready are free. The deadline and the
# mode bits hold their values, and a waiting request is kept. The checker's
# helper assertions tie its wait count to the gate's timer, because abc pdr
# did not close on the 24-bit deadline within the time limit.
[options]
mode prove
depth 3
timeout 480

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top ool_casc_gate ool_casc_gate.v ool_casc_gate_checker.sv
setundef -anyseq
prep -top ool_casc_gate

[files]
rtl/ool_casc_gate.v
dv/checkers/ool_casc_gate_checker.sv
