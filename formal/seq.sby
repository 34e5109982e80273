# usp_seq control properties (formal/seq_props.sv), full proof by property-directed reachability.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . seq_props.sv usp_seq.v --top seq_props
prep -top seq_props

[files]
seq_props.sv
../rtl/usp_seq.v
../rtl/include/usp_defs.vh
