+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_fifo_mem.v
tb/env/unit/env_fifo_mem/tb_env_fifo_mem.sv
