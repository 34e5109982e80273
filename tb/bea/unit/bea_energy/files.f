+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_energy.v
tb/bea/unit/bea_energy/tb_bea_energy.sv
