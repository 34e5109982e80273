+incdir+rtl/include
rtl/usp_mac.v
tb/checkers/usp_mac_chk.sv
tb/unit/mac/tb_mac.sv
