+incdir+rtl/sdf/include
rtl/sdf/sdf_regs.v
tb/checkers/sdf_shadow_formal_sva.sv
tb/sdf/unit/formal_sva_shadow/tb_sdf_formal_sva_shadow.sv
