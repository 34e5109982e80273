+incdir+rtl/include
rtl/usp_validate.v
rtl/usp_loader.v
tb/checkers/usp_loader_formal_sva.sv
tb/unit/formal_sva_loader/tb_formal_sva_loader.sv
