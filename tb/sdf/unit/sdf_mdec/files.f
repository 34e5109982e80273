+incdir+rtl/sdf/include
rtl/sdf/sdf_mdec.v
tb/sdf/unit/sdf_mdec/tb_sdf_mdec.sv
