+incdir+rtl/include
rtl/usp_xbar_rd.v
rtl/usp_xbar_wr.v
tb/checkers/usp_xbar_chk.sv
tb/unit/xbar/tb_xbar.sv
