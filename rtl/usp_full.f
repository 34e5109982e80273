// ubiety-spectra file list, full link mask. Paths are relative to the repository root.
+incdir+rtl/include
+incdir+rtl/include/full
rtl/usp_rst_sync.v
rtl/usp_sram_sp.v
rtl/usp_imem.v
rtl/usp_coef_mem.v
rtl/usp_rot.v
rtl/usp_rf.v
rtl/usp_xbar_rd.v
rtl/usp_xbar_wr.v
rtl/usp_mac.v
rtl/usp_alu.v
rtl/usp_seq.v
rtl/usp_ibank.v
rtl/usp_obank.v
rtl/usp_axi_rd.v
rtl/usp_axi_wr.v
rtl/usp_validate.v
rtl/usp_loader.v
rtl/usp_ctrl.v
rtl/usp_top.v
