+incdir+rtl/include
rtl/usp_ctrl.v
tb/checkers/usp_ctrl_chk.sv
tb/unit/ctrl/tb_ctrl.sv
