+incdir+rtl/include
rtl/usp_axi_wr.v
tb/checkers/usp_axi_wr_formal_sva.sv
tb/unit/formal_sva_axi_wr/tb_formal_sva_axi_wr.sv
