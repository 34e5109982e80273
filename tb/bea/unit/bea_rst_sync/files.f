+incdir+rtl/bea/include
+incdir+tb/bea/unit
rtl/bea/bea_rst_sync.v
tb/bea/unit/bea_rst_sync/tb_bea_rst_sync.sv
