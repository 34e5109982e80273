+incdir+rtl/sdf/include
rtl/sdf/sdf_sync.v
tb/sdf/unit/sdf_sync/tb_sdf_sync.sv
