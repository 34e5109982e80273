+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_fifo_mem.v
rtl/env/env_in.v
tb/env/unit/env_in/tb_env_in.sv
