+incdir+rtl/sdf/include
rtl/sdf/sdf_supervise.v
tb/sdf/unit/sdf_supervise/tb_sdf_supervise.sv
