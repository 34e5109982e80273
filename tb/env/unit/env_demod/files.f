+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_demod.v
tb/env/unit/env_demod/tb_env_demod.sv
