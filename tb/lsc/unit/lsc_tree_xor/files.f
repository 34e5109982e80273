+incdir+rtl/lsc/include
+incdir+tb/lsc/unit
rtl/lsc/lsc_tree_xor.v
tb/lsc/common/lsc_ref_units.sv
tb/lsc/unit/lsc_tree_xor/tb_lsc_tree_xor.sv
