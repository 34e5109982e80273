# Yosys elaboration checks and cell counts for one build (env MASK = trimmed | full).
# 1) behavioral RAM models: hierarchy, proc, check -assert, no latch or SR cell, no loop.
# 2) IHP SRAM macros as black boxes: generic synthesis and the cell count report.
yosys -import

set mask $::env(MASK)
set pdk  $::env(PDK_ROOT)
set sram "$pdk/ihp-sg13g2/libs.ref/sg13g2_sram/verilog"
set out  "build/elab"

# ---- 1: structural checks on the RTL as simulated
read_slang -f rtl/usp_$mask.f --top usp_top
hierarchy -check -top usp_top
proc
flatten
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
# A combinational loop makes check report it; also ask for strongly connected components.
scc -expect 0
design -reset

# ---- 2: cell counts with the macros in place of the behavioral RAMs
read_verilog -lib $sram/RM_IHPSG13_1P_1024x16_c2_bm_bist.v
read_verilog -lib $sram/RM_IHPSG13_1P_512x64_c2_bm_bist.v
read_slang -f rtl/usp_$mask.f --top usp_top -D USP_SRAM_MACRO
hierarchy -check -top usp_top
synth -top usp_top -flatten
check -assert
select -assert-none t:\$_DLATCH_* t:\$_SR_* t:\$dlatch
tee -o $out/$mask.cells.txt stat
