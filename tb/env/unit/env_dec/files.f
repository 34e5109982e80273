+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_dec.v
tb/env/unit/env_dec/tb_env_dec.sv
