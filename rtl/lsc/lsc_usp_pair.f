// Lockstep engine pair file list: the engine's trimmed build, then the lockstep comparator.
// Paths are relative to the repository root.
-f rtl/usp_trimmed.f
+incdir+rtl/lsc/include
rtl/lsc/lsc_rst_sync.v
rtl/lsc/lsc_delay.v
rtl/lsc/lsc_tree_xor.v
rtl/lsc/lsc_tree_eq.v
rtl/lsc/lsc_cmp.v
rtl/lsc/lsc_err.v
rtl/lsc/lsc_selftest.v
rtl/lsc/lsc_regs.v
rtl/lsc/lsc_top.v
rtl/lsc/lsc_usp_pair.v
