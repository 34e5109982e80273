+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_regs.v
tb/checkers/bea_regs_formal_sva.sv
tb/bea/unit/bea_regs/tb_bea_regs.sv
tb/bea/unit/formal_sva_regs/tb_bea_formal_sva_regs.sv
