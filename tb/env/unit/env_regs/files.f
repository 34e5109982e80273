+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_regs.v
tb/env/unit/env_regs/tb_env_regs.sv
