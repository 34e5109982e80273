# Yosys elaboration checks and cell counts of the lockstep comparator (env PDK_ROOT).
# 1) lsc_top: hierarchy, proc, check -assert, no latch or SR cell, no combinational loop.
# 2) lsc_top: generic synthesis, the two trees kept as their own hierarchy; cell count.
# 3) lsc_usp_pair with the behavioral RAM models: the checks of 1).
# 4) lsc_usp_pair with the IHP SRAM macros as black boxes: generic synthesis, cell count.
yosys -import

set pdk  $::env(PDK_ROOT)
set sram "$pdk/ihp-sg13g2/libs.ref/sg13g2_sram/lib"
set out  "build/elab"

proc lsc_checks {top} {
  hierarchy -check -top $top
  yosys proc
  # the checks look across the kept tree modules too
  setattr -mod -unset keep_hierarchy
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
  # A combinational loop makes check report it; also ask for strongly connected components.
  scc -expect 0
  design -reset
}

# ---- 1: structural checks of lsc_top as simulated
read_slang -f rtl/lsc/lsc.f --top lsc_top
lsc_checks lsc_top

# ---- 2: lsc_top cell count. As in the stock flow, the front end keeps the hierarchy and the
# flattening stops at the two trees (keep_hierarchy); the last count is the design total.
read_slang --keep-hierarchy -f rtl/lsc/lsc.f --top lsc_top
hierarchy -check -top lsc_top
synth -top lsc_top -flatten
check -assert
select -assert-none t:\$_DLATCH_* t:\$_SR_* t:\$dlatch
# the two trees survive the flattening as their own modules
select -assert-mod-count 2 A:keep_hierarchy
tee -o $out/lsc.cells.txt stat -top lsc_top
design -reset

# ---- 3: structural checks of the engine pair with the behavioral RAM models
read_slang -f rtl/lsc/lsc_usp_pair.f --top lsc_usp_pair
lsc_checks lsc_usp_pair

# ---- 4: engine pair cell count with the macros in place of the behavioral RAMs
read_liberty -lib $sram/RM_IHPSG13_1P_1024x16_c2_bm_bist_typ_1p20V_25C.lib
read_liberty -lib $sram/RM_IHPSG13_1P_512x64_c2_bm_bist_typ_1p20V_25C.lib
read_slang --keep-hierarchy -f rtl/lsc/lsc_usp_pair.f --top lsc_usp_pair -D USP_SRAM_MACRO
hierarchy -check -top lsc_usp_pair
synth -top lsc_usp_pair -flatten
check -assert
select -assert-none t:\$_DLATCH_* t:\$_SR_* t:\$dlatch
tee -o $out/lsc_usp_pair.cells.txt stat -top lsc_usp_pair
design -reset
