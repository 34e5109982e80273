+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_hilbert.v
tb/env/unit/env_hilbert/tb_env_hilbert.sv
