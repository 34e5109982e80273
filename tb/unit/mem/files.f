+incdir+rtl/include
rtl/usp_sram_sp.v
rtl/usp_imem.v
rtl/usp_coef_mem.v
tb/checkers/usp_mem_chk.sv
tb/unit/mem/tb_mem.sv
