+incdir+rtl/include
rtl/usp_ibank.v
rtl/usp_obank.v
tb/checkers/usp_banks_chk.sv
tb/unit/banks/tb_banks.sv
