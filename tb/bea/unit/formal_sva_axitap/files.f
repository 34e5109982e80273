+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_axitap.v
tb/checkers/bea_tap_ref.sv
tb/checkers/bea_tap_chk.sv
tb/bea/top/bea_tb_axiw.sv
tb/bea/unit/bea_axitap/tb_bea_axitap.sv
tb/bea/unit/formal_sva_axitap/tb_bea_formal_sva_axitap.sv
