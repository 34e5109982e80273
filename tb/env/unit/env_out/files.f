+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_fifo_mem.v
rtl/env/env_out.v
tb/env/unit/env_out/tb_env_out.sv
