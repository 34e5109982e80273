# bea_regs APB4 access rules (formal/bea_regs_props.sv): PREADY, PRDATA and PSLVERR outside
# the access phase, PSLVERR for every refused access, no state change or downstream write on
# PSLVERR, CTRL writes with strobes; the master follows the protocol. Full proof by
# k-induction.
[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -I . bea_regs_props.sv bea_regs.v --top bea_regs_props
prep -top bea_regs_props
flatten
opt -fast
setundef -anyseq

[files]
bea_regs_props.sv
../rtl/bea/bea_regs.v
../rtl/bea/include/bea_defs.vh
