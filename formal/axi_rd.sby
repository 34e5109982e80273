# usp_axi_rd control properties (formal/axi_rd_props.sv), full proof by property-directed reachability.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . axi_rd_props.sv usp_axi_rd.v --top axi_rd_props
prep -top axi_rd_props

[files]
axi_rd_props.sv
../rtl/usp_axi_rd.v
../rtl/include/usp_defs.vh
