# Yosys elaboration checks and cell count of the sigma-delta front end (sdf_top, rtl/sdf/sdf.f).
# 1) hierarchy, proc, check -assert, no latch or SR cell, no combinational loop.
# 2) generic synthesis and the flattened cell count report.
# read_slang defines SYNTHESIS, so the synchronizer's simulation-only model is not elaborated.
yosys -import

set out "build/elab"

# ---- 1: structural checks on the RTL as simulated
read_slang -f rtl/sdf/sdf.f --top sdf_top
hierarchy -check -top sdf_top
yosys proc
flatten
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
# A combinational loop makes check report it; also ask for strongly connected components.
scc -expect 0
design -reset

# ---- 2: cell count
read_slang -f rtl/sdf/sdf.f --top sdf_top
hierarchy -check -top sdf_top
synth -top sdf_top -flatten
check -assert
select -assert-none t:\$_DLATCH_* t:\$_SR_* t:\$dlatch
tee -o $out/sdf.cells.txt stat
design -reset
