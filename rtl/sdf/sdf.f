// Sigma-delta front end file list, dependency order. Paths are relative to the repository root.
+incdir+rtl/sdf/include
rtl/sdf/sdf_rst_sync.v
rtl/sdf/sdf_sync.v
rtl/sdf/sdf_clkgen.v
rtl/sdf/sdf_mdec.v
rtl/sdf/sdf_capture.v
rtl/sdf/sdf_integ.v
rtl/sdf/sdf_comb.v
rtl/sdf/sdf_cmp.v
rtl/sdf/sdf_evf.v
rtl/sdf/sdf_supervise.v
rtl/sdf/sdf_fifo_mem.v
rtl/sdf/sdf_fifo.v
rtl/sdf/sdf_regs.v
rtl/sdf/sdf_top.v
