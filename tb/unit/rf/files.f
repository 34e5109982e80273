+incdir+rtl/include
rtl/usp_rf.v
tb/checkers/usp_rf_chk.sv
tb/unit/rf/tb_rf.sv
