+incdir+rtl/lsc/include
+incdir+tb/lsc/unit
rtl/lsc/lsc_delay.v
tb/lsc/common/lsc_ref_units.sv
tb/lsc/unit/lsc_delay/tb_lsc_delay.sv
