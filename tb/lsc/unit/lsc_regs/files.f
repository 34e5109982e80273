+incdir+rtl/lsc/include
+incdir+tb/lsc/unit
rtl/lsc/lsc_regs.v
tb/lsc/common/lsc_ref_units.sv
tb/lsc/common/lsc_tb_apb.sv
tb/lsc/unit/lsc_regs/tb_lsc_regs.sv
