+incdir+rtl/include
+incdir+tb/unit/loader
rtl/usp_sram_sp.v
rtl/usp_imem.v
rtl/usp_coef_mem.v
rtl/usp_axi_rd.v
rtl/usp_validate.v
rtl/usp_loader.v
tb/checkers/usp_axi_chk.sv
tb/checkers/usp_loader_chk.sv
tb/unit/axi_rd/tb_axi_rd_slave.sv
tb/unit/loader/tb_loader.sv
