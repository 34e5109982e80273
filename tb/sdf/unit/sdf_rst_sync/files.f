+incdir+rtl/sdf/include
rtl/sdf/sdf_rst_sync.v
tb/sdf/unit/sdf_rst_sync/tb_sdf_rst_sync.sv
