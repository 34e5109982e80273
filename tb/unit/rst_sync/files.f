+incdir+rtl/include
rtl/usp_rst_sync.v
tb/unit/rst_sync/tb_rst_sync.sv
