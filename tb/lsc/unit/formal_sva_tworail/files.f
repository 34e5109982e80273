+incdir+rtl/lsc/include
+incdir+formal
+incdir+tb/lsc/unit
rtl/lsc/lsc_rst_sync.v
rtl/lsc/lsc_delay.v
rtl/lsc/lsc_tree_xor.v
rtl/lsc/lsc_tree_eq.v
rtl/lsc/lsc_cmp.v
rtl/lsc/lsc_err.v
rtl/lsc/lsc_selftest.v
tb/checkers/lsc_formal_sva.sv
tb/lsc/unit/formal_sva_tworail/tb_lsc_formal_sva_tworail.sv
