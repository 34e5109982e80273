# usp_axi_wr control properties (formal/axi_wr_props.sv), full proof by property-directed reachability.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . axi_wr_props.sv usp_axi_wr.v --top axi_wr_props
prep -top axi_wr_props

[files]
axi_wr_props.sv
../rtl/usp_axi_wr.v
../rtl/include/usp_defs.vh
