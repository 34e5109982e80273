# Yosys elaboration checks and cell count of the envelope demodulator (env_top, rtl/env/env.f).
# 1) hierarchy, proc, check -assert, no latch or SR cell, no combinational loop.
# 2) generic synthesis and the flattened cell count report.
yosys -import

set out "build/elab"

# ---- 1: structural checks on the RTL as simulated
read_slang -f rtl/env/env.f --top env_top
hierarchy -check -top env_top
yosys proc
flatten
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
# A combinational loop makes check report it; also ask for strongly connected components.
scc -expect 0
design -reset

# ---- 2: cell count
read_slang -f rtl/env/env.f --top env_top
hierarchy -check -top env_top
synth -top env_top -flatten
check -assert
select -assert-none t:\$_DLATCH_* t:\$_SR_* t:\$dlatch
tee -o $out/env.cells.txt stat
design -reset
