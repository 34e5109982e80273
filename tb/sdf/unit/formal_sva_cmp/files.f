+incdir+rtl/sdf/include
rtl/sdf/sdf_cmp.v
tb/checkers/sdf_cmp_formal_sva.sv
tb/sdf/unit/formal_sva_cmp/tb_sdf_formal_sva_cmp.sv
