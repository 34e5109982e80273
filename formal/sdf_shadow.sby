# Staged live settings of sdf_regs (formal/sdf_shadow_props.sv): the offset and threshold sets
# in force follow the update rule, change only at a boundary, a stop or a stopped filter's write,
# and only to the whole staged set; full proof by k-induction with the wrapper's lemma, which is
# proved together with it.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . sdf_shadow_props.sv sdf_regs.v --top sdf_shadow_props
prep -top sdf_shadow_props
# x bits (out-of-range part-selects) become free values: an over-approximation
flatten
opt -fast
setundef -anyseq

[files]
sdf_shadow_props.sv
../rtl/sdf/sdf_regs.v
../rtl/sdf/include/sdf_defs.vh
