+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_rst_sync.v
tb/env/unit/env_rst_sync/tb_env_rst_sync.sv
