+incdir+rtl/include
rtl/usp_axi_rd.v
tb/checkers/usp_axi_chk.sv
tb/unit/axi_rd/tb_axi_rd_slave.sv
tb/unit/axi_rd/tb_axi_rd.sv
