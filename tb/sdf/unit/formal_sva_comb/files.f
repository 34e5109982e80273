+incdir+rtl/sdf/include
rtl/sdf/sdf_comb.v
tb/checkers/sdf_comb_formal_sva.sv
tb/sdf/unit/formal_sva_comb/tb_sdf_formal_sva_comb.sv
