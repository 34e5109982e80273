// Envelope demodulator file list, dependency order. Paths are relative to the repository root.
+incdir+rtl/env/include
rtl/env/env_rst_sync.v
rtl/env/env_fifo_mem.v
rtl/env/env_in.v
rtl/env/env_coef_mem.v
rtl/env/env_state_mem.v
rtl/env/env_mac.v
rtl/env/env_hilbert.v
rtl/env/env_demod.v
rtl/env/env_cordic.v
rtl/env/env_dec.v
rtl/env/env_out.v
rtl/env/env_regs.v
rtl/env/env_seq.v
rtl/env/env_top.v
