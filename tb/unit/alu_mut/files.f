+incdir+rtl/include
rtl/usp_alu.v
tb/checkers/usp_alu_chk.sv
tb/unit/alu_mut/tb_alu_mut.sv
