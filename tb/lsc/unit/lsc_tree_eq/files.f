+incdir+rtl/lsc/include
+incdir+tb/lsc/unit
rtl/lsc/lsc_tree_eq.v
tb/lsc/common/lsc_ref_units.sv
tb/lsc/unit/lsc_tree_eq/tb_lsc_tree_eq.sv
