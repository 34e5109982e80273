+incdir+rtl/lsc/include
+incdir+tb/lsc/unit
rtl/lsc/lsc_rst_sync.v
tb/lsc/common/lsc_ref_units.sv
tb/lsc/unit/lsc_rst_sync/tb_lsc_rst_sync.sv
