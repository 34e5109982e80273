# lsc_tworail: formal/lsc_tworail_props.sv over the comparator's units (formal/lsc_core.svh); full
# proof by k-induction.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I . lsc_tworail_props.sv lsc_rst_sync.v lsc_delay.v lsc_tree_xor.v lsc_tree_eq.v lsc_cmp.v lsc_err.v lsc_selftest.v --top lsc_tworail_props
prep -top lsc_tworail_props
flatten
opt -fast
setundef -anyseq

[files]
lsc_tworail_props.sv
lsc_core.svh
../rtl/lsc/lsc_rst_sync.v
../rtl/lsc/lsc_delay.v
../rtl/lsc/lsc_tree_xor.v
../rtl/lsc/lsc_tree_eq.v
../rtl/lsc/lsc_cmp.v
../rtl/lsc/lsc_err.v
../rtl/lsc/lsc_selftest.v
../rtl/lsc/include/lsc_defs.vh
