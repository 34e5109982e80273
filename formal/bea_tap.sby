# bea_axitap against the specification's tap bookkeeping (formal/bea_tap_props.sv): the tap
# never loses a beat; closes, bad and ok flags and event flags as specified; at most one burst
# outstanding, an abandoned burst closed with ok = 0, every open with no answering B tracked;
# any bus input, any settings. Full proof by k-induction with the wrapper's lemmas, proved with
# it. Depth 7: the base case reaches a second B after an answer and an abandon's close from
# reset, so a fault there is a counterexample, not only a failed induction step.
[options]
mode prove
depth 7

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
