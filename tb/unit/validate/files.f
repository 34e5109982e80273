+incdir+rtl/include
rtl/usp_validate.v
tb/unit/validate/tb_validate.sv
