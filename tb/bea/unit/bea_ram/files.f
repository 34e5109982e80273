+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_ram.v
tb/bea/unit/bea_ram/tb_bea_ram.sv
