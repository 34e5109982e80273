+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_axitap.v
tb/checkers/bea_tap_ref.sv
tb/bea/top/bea_tb_axiw.sv
tb/bea/unit/bea_axitap/tb_bea_axitap.sv
