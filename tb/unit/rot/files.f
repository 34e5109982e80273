+incdir+rtl/include
rtl/usp_rot.v
tb/checkers/usp_rot_chk.sv
tb/unit/rot/tb_rot.sv
