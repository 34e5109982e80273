+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_level.v
tb/bea/unit/bea_level/tb_bea_level.sv
