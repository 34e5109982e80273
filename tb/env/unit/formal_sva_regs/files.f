+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_regs.v
tb/checkers/env_regs_formal_sva.sv
tb/env/unit/formal_sva_regs/tb_env_formal_sva_regs.sv
