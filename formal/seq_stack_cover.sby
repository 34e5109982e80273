# Non-vacuity of the usp_seq loop stack proof (formal/seq_stack_props.sv): under the same
# assumptions, nested loop pushes are reachable.
[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang -I . seq_stack_props.sv usp_seq.v --top seq_stack_props
prep -top seq_stack_props

[files]
seq_stack_props.sv
../rtl/usp_seq.v
../rtl/include/usp_defs.vh
