+incdir+rtl/include
rtl/usp_axi_wr.v
tb/checkers/usp_axi_chk.sv
tb/unit/axi_wr/tb_axi_wr.sv
