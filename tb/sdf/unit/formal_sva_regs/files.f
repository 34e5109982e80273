+incdir+rtl/sdf/include
rtl/sdf/sdf_regs.v
tb/checkers/sdf_regs_model.sv
tb/checkers/sdf_regs_formal_sva.sv
tb/sdf/unit/formal_sva_regs/tb_sdf_formal_sva_regs.sv
