# usp_loader control properties (formal/loader_props.sv), full proof by property-directed reachability.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . loader_props.sv usp_loader.v usp_validate.v --top loader_props
prep -top loader_props
# x bits of the lowered part-selects and divisions become free values (over-approximation)
flatten
techmap
opt -fast
setundef -anyseq

[files]
loader_props.sv
../rtl/usp_loader.v
../rtl/usp_validate.v
../rtl/include/usp_defs.vh
../rtl/include/usp_loader_states.vh
