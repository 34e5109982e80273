# sdf_comb schedule (formal/sdf_comb_props.sv): service only while pending, one a cycle, within
# the slot bound, every served request out once at its fixed edge; full proof by k-induction
# with the wrapper's lemma, which is proved together with it.
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -I . sdf_comb_props.sv sdf_comb.v --top sdf_comb_props
prep -top sdf_comb_props
flatten
opt -fast
setundef -anyseq

[files]
sdf_comb_props.sv
../rtl/sdf/sdf_comb.v
../rtl/sdf/include/sdf_defs.vh
