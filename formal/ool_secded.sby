[tasks]
secded_prove

[options]
mode prove
depth 1
timeout 480

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top ool_secded_dec ool_secded_enc.v ool_secded_dec.v ool_secded_props.sv
setundef -anyseq
prep -top ool_secded_dec

[files]
rtl/lib/ool_secded_enc.v
rtl/lib/ool_secded_dec.v
formal/ool_secded_props.sv
