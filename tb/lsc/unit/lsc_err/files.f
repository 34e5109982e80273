+incdir+rtl/lsc/include
+incdir+tb/lsc/unit
rtl/lsc/lsc_err.v
tb/lsc/common/lsc_ref_units.sv
tb/lsc/unit/lsc_err/tb_lsc_err.sv
