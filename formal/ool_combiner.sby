[tasks]
combiner_prove
combiner_cells
combiner_flags

# Two branches. The proof covers admission, the operands and cascade entry
# that reach the products, and the cell's valid and flags. Building the model
# takes most of the time, so the limit is 900 s. abc pdr did not close on the
# cell valid, which depends only on the last 25 cycles of beats, so
# combiner_cells proves it by induction over 28 steps, longer than the
# 25-stage path from s_pass_valid to m_cell_valid. The cell flags have a task
# of their own, combiner_flags.
[options]
mode prove
timeout 1800
combiner_cells: depth 28

[engines]
combiner_prove: abc pdr
combiner_flags: abc pdr
combiner_cells: smtbmc yices

[script]
combiner_prove: read_slang -D FORMAL -I . -G NUM_BRANCHES=2 --top ool_combiner ool_recip.v ool_combiner.v ool_combiner_terms.v ool_combiner_block.v ool_combiner_cell.v ool_combiner_checker.sv
combiner_flags: read_slang -D FORMAL -D CELL_FLAGS_PROOF -I . -G NUM_BRANCHES=2 --top ool_combiner ool_recip.v ool_combiner.v ool_combiner_terms.v ool_combiner_block.v ool_combiner_cell.v ool_combiner_checker.sv
combiner_cells: read_slang -D FORMAL -D CELL_VALID_PROOF -I . -G NUM_BRANCHES=2 --top ool_combiner ool_recip.v ool_combiner.v ool_combiner_terms.v ool_combiner_block.v ool_combiner_cell.v ool_combiner_checker.sv
setundef -anyseq
prep -top ool_combiner
# Turn the data outputs into internal wires, so that the products and the
# reciprocal fall out of the model
delete -port ool_combiner/m_cell_i ool_combiner/m_cell_q ool_combiner/m_cell_csi
delete -port ool_combiner/m_sum_num_i ool_combiner/m_sum_num_q ool_combiner/m_sum_den
flatten
setattr -unset keep
setattr -unset keep w:*
opt_clean
# The table look-ups at a stride that is not a power of two map to shifts
# whose out-of-range bits are undefined, which the AIG cannot hold
techmap t:$shiftx
setundef -anyseq

[files]
rtl/ool_defs.vh
rtl/ool_recip.v
rtl/ool_combiner.v
rtl/ool_combiner_terms.v
rtl/ool_combiner_block.v
rtl/ool_combiner_cell.v
dv/checkers/ool_combiner_checker.sv
