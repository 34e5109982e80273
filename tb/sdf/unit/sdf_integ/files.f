+incdir+rtl/sdf/include
+incdir+tb/sdf/unit
rtl/sdf/sdf_integ.v
tb/sdf/unit/sdf_integ/tb_sdf_integ.sv
