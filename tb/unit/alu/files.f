+incdir+rtl/include
rtl/usp_alu.v
tb/checkers/usp_alu_chk.sv
tb/unit/alu/tb_alu.sv
