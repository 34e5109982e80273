# sdf_fifo with sdf_fifo_mem (formal/sdf_fifo_props.sv): level, drop on full, hold, order;
# full proof by k-induction with the wrapper's lemmas, which are proved together with it.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . sdf_fifo_props.sv sdf_fifo.v sdf_fifo_mem.v --top sdf_fifo_props
prep -top sdf_fifo_props
# x bits (out-of-range part-selects) become free values: an over-approximation
flatten
opt -fast
setundef -anyseq

[files]
sdf_fifo_props.sv
../rtl/sdf/sdf_fifo.v
../rtl/sdf/sdf_fifo_mem.v
../rtl/sdf/include/sdf_defs.vh
