# Pre-placement synthesis of the trimmed build for make sta-pre: IHP SG13G2 slow-corner cells,
# SRAM macros as Liberty black boxes, abc mapping for 12.5 ns with buffering and sizing (driver
# and load as in the OpenROAD flow's platform settings). Env: PDK_ROOT, STA_OUT.
yosys -import

set lib  "$::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
set sram "$::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib"
set out  $::env(STA_OUT)
set dont_use {-dont_use sg13g2_dfrbp_2 -dont_use sg13g2_lgcp_1 -dont_use sg13g2_sighold
  -dont_use sg13g2_slgcp_1}

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr

read_liberty -lib $lib
read_liberty -lib $sram/RM_IHPSG13_1P_1024x16_c2_bm_bist_slow_1p08V_125C.lib
read_liberty -lib $sram/RM_IHPSG13_1P_512x64_c2_bm_bist_slow_1p08V_125C.lib
read_slang -f rtl/usp_trimmed.f --top usp_top -D USP_SRAM_MACRO
hierarchy -check -top usp_top
synth -top usp_top -flatten
dfflibmap -liberty $lib {*}$dont_use
abc -D 12500 -constr $out/abc.constr -liberty $lib {*}$dont_use
setundef -zero
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
splitnets -ports
opt_clean -purge
# name each cell after the net it drives, so that flops carry their register names
autoname
tee -q -o $out/synth_stat.txt stat -liberty $lib
write_verilog -noattr -noexpr $out/usp_top.v
