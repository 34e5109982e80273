# Yosys elaboration checks and cell counts for one build (env MASK = trimmed | full).
# 1) behavioral RAM models: hierarchy, proc, check -assert, no latch or SR cell, no loop.
# 2) IHP SRAM macros as black boxes: generic synthesis and the cell count report.
# 3) and 4) the crossbars and usp_rot alone, for their own cell counts.
yosys -import

set mask $::env(MASK)
set pdk  $::env(PDK_ROOT)
set sram "$pdk/ihp-sg13g2/libs.ref/sg13g2_sram/lib"
set out  "build/elab"

# ---- 1: structural checks on the RTL as simulated
read_slang -f rtl/usp_$mask.f --top usp_top
hierarchy -check -top usp_top
yosys proc
flatten
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
# A combinational loop makes check report it; also ask for strongly connected components.
scc -expect 0
design -reset

# ---- 2: cell counts with the macros in place of the behavioral RAMs
# The macros' Liberty views give their port lists (black boxes).
read_liberty -lib $sram/RM_IHPSG13_1P_1024x16_c2_bm_bist_typ_1p20V_25C.lib
read_liberty -lib $sram/RM_IHPSG13_1P_512x64_c2_bm_bist_typ_1p20V_25C.lib
read_slang -f rtl/usp_$mask.f --top usp_top -D USP_SRAM_MACRO
hierarchy -check -top usp_top
synth -top usp_top
check -assert
select -assert-none t:\$_DLATCH_* t:\$_SR_* t:\$dlatch
# Flattened count: constants of absent links also trim the FU operand logic behind them.
flatten
opt -full
opt_clean
tee -o $out/$mask.cells.txt stat
design -reset

# ---- 3: the two crossbars alone, with this build's LINK_MASK
set mask_text [read [open rtl/include/$mask/usp_link_mask.vh]]
if {[string match "*{33{1'b1}}*" $mask_text]} {
  set link_mask "33'h1ffffffff"
} elseif {[regexp {33'h([0-9a-fA-F_]+)} $mask_text -> hex]} {
  set link_mask "33'h$hex"
} else {
  error "elab: cannot parse USP_LINK_MASK in rtl/include/$mask/usp_link_mask.vh"
}
foreach xbar {usp_xbar_rd usp_xbar_wr} {
  read_slang -I rtl/include rtl/$xbar.v --top $xbar -G LINK_MASK=$link_mask
  synth -top $xbar
  tee -o $out/$mask.$xbar.cells.txt stat
  design -reset
}

# ---- 4: the rotating-base unit alone; it has no link mask, so it is counted once
if {$mask eq "trimmed"} {
  read_slang -I rtl/include rtl/usp_rot.v --top usp_rot
  synth -top usp_rot
  tee -o $out/usp_rot.cells.txt stat
  design -reset
}
