+incdir+rtl/include
rtl/usp_axi_rd.v
tb/checkers/usp_axi_rd_formal_sva.sv
tb/unit/formal_sva_axi_rd/tb_formal_sva_axi_rd.sv
