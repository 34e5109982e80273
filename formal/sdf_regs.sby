# sdf_regs against the register model (tb/checkers/sdf_regs_model.sv) in
# formal/sdf_regs_props.sv: APB4 timing, PSLVERR rules, no change on error, locked settings,
# write one to clear; full proof by k-induction with the wrapper's lemmas, proved with it.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . sdf_regs_props.sv sdf_regs_model.sv sdf_regs.v --top sdf_regs_props
prep -top sdf_regs_props
# x bits (out-of-range part-selects) become free values: an over-approximation
flatten
opt -fast
setundef -anyseq

[files]
sdf_regs_props.sv
../tb/checkers/sdf_regs_model.sv
../rtl/sdf/sdf_regs.v
../rtl/sdf/include/sdf_defs.vh
