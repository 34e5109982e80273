# env_in and env_out with their env_fifo_mem (formal/env_fifo_props.sv): no drop at the input,
# no silent drop at the output, level, hold, order; k-induction with the wrapper's lemmas.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . env_fifo_props.sv env_in.v env_out.v env_fifo_mem.v --top env_fifo_props
prep -top env_fifo_props
flatten
opt -fast
setundef -anyseq

[files]
env_fifo_props.sv
../rtl/env/env_in.v
../rtl/env/env_out.v
../rtl/env/env_fifo_mem.v
../rtl/env/include/env_defs.vh
