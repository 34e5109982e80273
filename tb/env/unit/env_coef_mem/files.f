+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_coef_mem.v
tb/env/unit/env_coef_mem/tb_env_coef_mem.sv
