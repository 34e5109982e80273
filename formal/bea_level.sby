# bea_level against a reference of the level table (formal/bea_level_props.sv): hysteresis
# and debounce of every warning and alarm level, pins and decision strobe; free averages,
# thresholds and settings (locked while a channel is enabled). Full proof by k-induction with
# the wrapper's lemmas, proved with it.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . bea_level_props.sv bea_level_ref.sv bea_level.v --top bea_level_props
prep -top bea_level_props
flatten
opt -fast
setundef -anyseq

[files]
bea_level_props.sv
../tb/checkers/bea_level_ref.sv
../rtl/bea/bea_level.v
../rtl/bea/include/bea_defs.vh
