+incdir+rtl/lsc/include
+incdir+tb/lsc/unit
rtl/lsc/lsc_tree_xor.v
rtl/lsc/lsc_tree_eq.v
rtl/lsc/lsc_cmp.v
tb/lsc/common/lsc_ref_units.sv
tb/lsc/unit/lsc_cmp/tb_lsc_cmp.sv
