+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_in.v
tb/bea/unit/bea_in/tb_bea_in.sv
