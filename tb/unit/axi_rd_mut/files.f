+incdir+rtl/include
rtl/usp_axi_rd.v
tb/unit/axi_rd_mut/tb_axi_rd_mut.sv
