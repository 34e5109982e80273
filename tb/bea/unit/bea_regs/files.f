+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_regs.v
tb/bea/unit/bea_regs/tb_bea_regs.sv
