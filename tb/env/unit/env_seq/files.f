+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_seq.v
tb/checkers/env_seq_chk.sv
tb/env/unit/env_seq/tb_env_seq.sv
