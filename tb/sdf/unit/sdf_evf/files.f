+incdir+rtl/sdf/include
rtl/sdf/sdf_evf.v
tb/sdf/unit/sdf_evf/tb_sdf_evf.sv
