+incdir+rtl/lsc/include
+incdir+tb/lsc/unit
-f rtl/lsc/lsc.f
tb/lsc/common/lsc_tb_apb.sv
tb/checkers/lsc_formal_sva.sv
tb/lsc/unit/formal_sva_top/tb_lsc_formal_sva_top.sv
