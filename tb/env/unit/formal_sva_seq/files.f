+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_seq.v
tb/checkers/env_seq_chk.sv
tb/env/unit/formal_sva_seq/tb_env_formal_sva_seq.sv
