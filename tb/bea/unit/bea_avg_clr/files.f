+incdir+rtl/bea/include
+incdir+tb/bea/unit
+define+BEA_AVG_RECLEAR
rtl/bea/bea_avg.v
tb/bea/unit/bea_avg/tb_bea_avg.sv
tb/bea/unit/bea_avg_clr/tb_bea_avg_clr.sv
