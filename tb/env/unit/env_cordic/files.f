+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_cordic.v
tb/env/unit/env_cordic/tb_env_cordic.sv
