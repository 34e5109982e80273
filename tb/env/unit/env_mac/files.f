+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_mac.v
tb/env/unit/env_mac/tb_env_mac.sv
