# Non-vacuity of the frame latency proof (formal/latency_props.sv): under the same assumptions,
# a repeated loop, a dropped tick and a tick in T+L each reach an on-time result.
[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -G CNTW=2 -G BW=3 -I . latency_props.sv usp_ctrl.v usp_seq.v --top latency_props
prep -top latency_props

[files]
latency_props.sv
../rtl/usp_ctrl.v
../rtl/usp_seq.v
../rtl/include/usp_defs.vh
