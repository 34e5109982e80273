+incdir+rtl/sdf/include
+incdir+tb/sdf/unit
rtl/sdf/sdf_comb.v
tb/sdf/unit/sdf_comb/tb_sdf_comb.sv
