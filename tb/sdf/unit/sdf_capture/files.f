+incdir+rtl/sdf/include
rtl/sdf/sdf_capture.v
tb/sdf/unit/sdf_capture/tb_sdf_capture.sv
