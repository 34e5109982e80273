+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_ram.v
rtl/bea/bea_mem.v
tb/bea/unit/bea_mem/tb_bea_mem.sv
