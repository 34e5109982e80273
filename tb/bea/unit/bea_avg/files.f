+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_avg.v
tb/bea/unit/bea_avg/tb_bea_avg.sv
