+incdir+rtl/sdf/include
+incdir+tb/sdf/unit
rtl/sdf/sdf_cmp.v
tb/sdf/unit/sdf_cmp/tb_sdf_cmp.sv
