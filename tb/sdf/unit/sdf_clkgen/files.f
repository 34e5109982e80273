+incdir+rtl/sdf/include
rtl/sdf/sdf_clkgen.v
tb/sdf/unit/sdf_clkgen/tb_sdf_clkgen.sv
