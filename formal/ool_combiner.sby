[tasks]
combiner_prove

# Two branches. The proof covers admission, the operands and cascade entry
# that reach the products, and the cell's valid and flags.
[options]
mode prove
timeout 480

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . -G NUM_BRANCHES=2 --top ool_combiner ool_recip.v ool_combiner.v ool_combiner_terms.v ool_combiner_block.v ool_combiner_cell.v ool_combiner_checker.sv
setundef -anyseq
prep -top ool_combiner
# Turn the data outputs into internal wires, so that the products and the
# reciprocal fall out of the model
delete -port ool_combiner/m_cell_i ool_combiner/m_cell_q ool_combiner/m_cell_csi
delete -port ool_combiner/m_sum_num_i ool_combiner/m_sum_num_q ool_combiner/m_sum_den
flatten
setattr -unset keep
setattr -unset keep w:*
# Free the products, which no asserted signal depends on, to keep the model small
cutpoint t:$mul
techmap t:$shiftx
setundef -anyseq
opt_clean

[files]
rtl/ool_defs.vh
rtl/ool_recip.v
rtl/ool_combiner.v
rtl/ool_combiner_terms.v
rtl/ool_combiner_block.v
rtl/ool_combiner_cell.v
dv/checkers/ool_combiner_checker.sv
