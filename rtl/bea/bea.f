// Band-energy alarm file list, dependency order. Paths are relative to the repository root.
+incdir+rtl/bea/include
rtl/bea/bea_rst_sync.v
rtl/bea/bea_ram.v
rtl/bea/bea_in.v
rtl/bea/bea_axitap.v
rtl/bea/bea_energy.v
rtl/bea/bea_avg.v
rtl/bea/bea_level.v
rtl/bea/bea_mem.v
rtl/bea/bea_regs.v
rtl/bea/bea_top.v
