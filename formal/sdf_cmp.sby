# sdf_cmp hysteresis state machines (formal/sdf_cmp_props.sv): the compared value is cut from
# the filter and free within the specification's range; full proof by k-induction with the
# wrapper's lemmas, which are proved together with it.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . sdf_cmp_props.sv sdf_cmp.v --top sdf_cmp_props
prep -top sdf_cmp_props
flatten
cutpoint sdf_cmp_props/u_dut.cmp_value
opt_clean

[files]
sdf_cmp_props.sv
../rtl/sdf/sdf_cmp.v
../rtl/sdf/include/sdf_defs.vh
