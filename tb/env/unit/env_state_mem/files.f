+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_state_mem.v
tb/env/unit/env_state_mem/tb_env_state_mem.sv
