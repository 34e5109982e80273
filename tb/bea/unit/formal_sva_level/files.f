+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_level.v
tb/checkers/bea_level_ref.sv
tb/checkers/bea_level_formal_sva.sv
tb/bea/unit/bea_level/tb_bea_level.sv
tb/bea/unit/formal_sva_level/tb_bea_formal_sva_level.sv
