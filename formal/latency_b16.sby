# Fixed frame latency of usp_ctrl with usp_seq (formal/latency_props.sv) for N 1..512, no loop
# or one loop of count 1..1,024 and body 16 (the loop shape of the FIR program): full
# proof by k-induction with the wrapper's lemmas, which are proved with the properties.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -G CNTW=10 -G BW=5 -G BODY=16 -I . latency_props.sv usp_ctrl.v usp_seq.v --top latency_props
prep -top latency_props

[files]
latency_props.sv
../rtl/usp_ctrl.v
../rtl/usp_seq.v
../rtl/include/usp_defs.vh
