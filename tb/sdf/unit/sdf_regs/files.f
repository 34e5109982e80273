+incdir+rtl/sdf/include
rtl/sdf/sdf_regs.v
tb/sdf/unit/sdf_regs/tb_sdf_regs.sv
