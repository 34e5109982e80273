+incdir+rtl/include
rtl/usp_seq.v
tb/checkers/usp_seq_chk.sv
tb/unit/seq/tb_seq.sv
