+incdir+rtl/sdf/include
rtl/sdf/sdf_fifo_mem.v
rtl/sdf/sdf_fifo.v
tb/sdf/unit/sdf_fifo/tb_sdf_fifo.sv
