# lsc_top: formal/lsc_top_props.sv over the whole block (register bank included, free APB
# master); full proof by k-induction.
[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -I . lsc_top_props.sv lsc_rst_sync.v lsc_delay.v lsc_tree_xor.v lsc_tree_eq.v lsc_cmp.v lsc_err.v lsc_selftest.v lsc_regs.v lsc_top.v --top lsc_top_props
prep -top lsc_top_props
flatten
opt -fast
setundef -anyseq

[files]
lsc_top_props.sv
../rtl/lsc/lsc_rst_sync.v
../rtl/lsc/lsc_delay.v
../rtl/lsc/lsc_tree_xor.v
../rtl/lsc/lsc_tree_eq.v
../rtl/lsc/lsc_cmp.v
../rtl/lsc/lsc_err.v
../rtl/lsc/lsc_selftest.v
../rtl/lsc/lsc_regs.v
../rtl/lsc/lsc_top.v
../rtl/lsc/include/lsc_defs.vh
