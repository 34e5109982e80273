+incdir+rtl/include
rtl/usp_seq.v
tb/checkers/usp_seq_formal_sva.sv
tb/unit/formal_sva_seq/tb_formal_sva_seq.sv
