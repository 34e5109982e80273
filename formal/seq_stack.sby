# usp_seq loop stack never overflows (formal/seq_stack_props.sv): k-induction with the lemmas
# of the wrapper, which are proved together with the property.
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . seq_stack_props.sv usp_seq.v --top seq_stack_props
prep -top seq_stack_props

[files]
seq_stack_props.sv
../rtl/usp_seq.v
../rtl/include/usp_defs.vh
