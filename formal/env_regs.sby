# env_regs (formal/env_regs_props.sv): APB rules of section 11.1 under a legal master;
# k-induction.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . env_regs_props.sv env_regs.v --top env_regs_props
prep -top env_regs_props
flatten
opt -fast
setundef -anyseq

[files]
env_regs_props.sv
../rtl/env/env_regs.v
../rtl/env/include/env_defs.vh
