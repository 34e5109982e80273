# env_seq (formal/env_seq_props.sv): no take before the previous sample's last state write,
# ops of a sum consecutive; k-induction (depth 48, one sample of 44 cycles) with lemmas on the
# sample registers.
[options]
mode prove
depth 48

[engines]
smtbmc yices

[script]
read_slang -I . env_seq_props.sv env_seq.v --top env_seq_props
prep -top env_seq_props
flatten
opt -fast
setundef -anyseq

[files]
env_seq_props.sv
../rtl/env/env_seq.v
../rtl/env/include/env_defs.vh
