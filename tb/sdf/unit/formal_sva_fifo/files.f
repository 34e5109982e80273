+incdir+rtl/sdf/include
rtl/sdf/sdf_fifo_mem.v
rtl/sdf/sdf_fifo.v
tb/checkers/sdf_fifo_formal_sva.sv
tb/sdf/unit/formal_sva_fifo/tb_sdf_formal_sva_fifo.sv
