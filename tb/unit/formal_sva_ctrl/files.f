+incdir+rtl/include
rtl/usp_ctrl.v
tb/checkers/usp_ctrl_formal_sva.sv
tb/unit/formal_sva_ctrl/tb_formal_sva_ctrl.sv
