# usp_ctrl control properties (formal/ctrl_props.sv), full proof by property-directed reachability.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . ctrl_props.sv usp_ctrl.v --top ctrl_props
prep -top ctrl_props

[files]
ctrl_props.sv
../rtl/usp_ctrl.v
../rtl/include/usp_defs.vh
