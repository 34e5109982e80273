# bea_axitap against the specification's tap bookkeeping (formal/bea_tap_props.sv): the tap
# never loses a beat; closes, bad and ok flags and event flags as specified; any bus input,
# any settings. Full proof by k-induction with the wrapper's lemmas, proved with it.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . bea_tap_props.sv bea_tap_ref.sv bea_axitap.v --top bea_tap_props
prep -top bea_tap_props
flatten
opt -fast
setundef -anyseq

[files]
bea_tap_props.sv
../tb/checkers/bea_tap_ref.sv
../rtl/bea/bea_axitap.v
../rtl/bea/include/bea_defs.vh
