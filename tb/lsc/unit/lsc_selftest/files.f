+incdir+rtl/lsc/include
+incdir+tb/lsc/unit
rtl/lsc/lsc_selftest.v
tb/lsc/common/lsc_ref_units.sv
tb/lsc/unit/lsc_selftest/tb_lsc_selftest.sv
