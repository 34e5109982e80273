+incdir+rtl/env/include
+incdir+tb/env/unit
rtl/env/env_fifo_mem.v
rtl/env/env_in.v
rtl/env/env_out.v
tb/checkers/env_infifo_chk.sv
tb/checkers/env_outfifo_chk.sv
tb/checkers/env_stream_chk.sv
tb/env/unit/formal_sva_fifo/tb_env_formal_sva_fifo.sv
