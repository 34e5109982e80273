# ubiety-spectra build: lint, test, elab. Every simulation builds in its own folder under build/.
# Unit tests live in tb/unit/<name>/ (tb_<name>.sv, files.f); top tests in tb/top/.

SHELL        := /bin/bash
PYTHON       ?= python3
VERILATOR    ?= verilator
IVERILOG     ?= iverilog
VVP          ?= vvp
YOSYS        ?= yosys
STA          ?= sta
SLANG        ?= slang
VERIBLE_FMT  ?= verible-verilog-format
BUILD        := build
JOBS         ?= $(shell nproc)
export TMPDIR ?= /tmp

# Verilator builds for tests: assertions on, random initial state, timing for the testbenches.
VL_TB_FLAGS  := --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM
VL_RUN_FLAGS := +verilator+rand+reset+2

UNIT_TESTS   := rst_sync mem rf rot xbar mac alu alu_mut seq banks axi_rd axi_rd_mut axi_wr validate \
                loader loader_abort ctrl
UNIT_SEEDS   := 1 2
TOP_TESTS    := $(shell cat tb/top/tests.txt 2>/dev/null | sed -e 's/\#.*//' | awk 'NF{print $$1}')
MASKS        := trimmed full
# Companion blocks after the sigma-delta front end, each in rtl/<blk>/ with its own fragments:
# tb/<blk>/build.mk (lint, elab, synthesis), tb/<blk>/<blk>.mk (tests), tb/<blk>/coverage.mk
# and formal/<blk>.mk (proofs, included by formal/formal.mk).
COMPANIONS   := bea lsc env

RTL_SRC      := $(wildcard rtl/*.v)
TB_SRC       := $(shell find tb -name '*.sv' -o -name '*.svh' 2>/dev/null)

.PHONY: all setup lint test elab sta-pre model-test unit-tests top-tests clean \
        $(addprefix unit-,$(UNIT_TESTS))

all: lint test elab

setup:
	$(PYTHON) -m pip install -r model/requirements.txt

# ------------------------------------------------------------------ lint
# Waivers, each with its reason:
#  Verilator UNUSEDPARAM and slang unused-parameter: every module includes the shared
#  usp_defs.vh (sdf_defs.vh in rtl/sdf/), so most of its localparams are unused in any one
#  module by design.
VL_LINT_WAIVERS    := -Wno-UNUSEDPARAM
SLANG_LINT_WAIVERS := -Wno-unused-parameter
SDF_SRC   := $(wildcard rtl/sdf/*.v rtl/sdf/include/*.vh)
COMPANION_SRC := $(foreach b,$(COMPANIONS),$(wildcard rtl/$(b)/*.v rtl/$(b)/include/*.vh))
FMT_FILES := $(RTL_SRC) $(wildcard rtl/include/*.vh rtl/include/*/*.vh) $(TB_SRC) $(SDF_SRC) \
             $(COMPANION_SRC)
lint:
	@for m in $(MASKS); do \
	  echo "== verilator --lint-only -Wall ($$m)"; \
	  $(VERILATOR) --lint-only -Wall $(VL_LINT_WAIVERS) -f rtl/usp_$$m.f --top-module usp_top || exit 1; \
	  echo "== slang ($$m)"; \
	  $(SLANG) -q -f rtl/usp_$$m.f --top usp_top -Wextra $(SLANG_LINT_WAIVERS) --error-limit=0 || exit 1; \
	done
	@echo "== verilator --lint-only -Wall (sdf)"
	@$(VERILATOR) --lint-only -Wall $(VL_LINT_WAIVERS) -f rtl/sdf/sdf.f --top-module sdf_top
	@echo "== slang (sdf)"
	@$(SLANG) -q -f rtl/sdf/sdf.f --top sdf_top -Wextra $(SLANG_LINT_WAIVERS) --error-limit=0
	@echo "== verible-verilog-format --verify"
	@bad=0; for f in $(FMT_FILES); do \
	  $(VERIBLE_FMT) --verify $$f > /dev/null 2>&1 || { echo "needs formatting: $$f"; bad=1; }; \
	done; exit $$bad
	@echo "lint: PASS"

# ------------------------------------------------------------------ test
test: model-test unit-tests top-tests
	@echo "test: PASS"

model-test:
	$(PYTHON) -m pytest -q -s model/tests model/sdf/tests

# Unit tests run in parallel; each builds in its own folder.
unit-tests:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix unit-,$(UNIT_TESTS))

# unit-<name>: build tb/unit/<name> with Verilator and run every seed; pass needs exit 0 and
# the testbench's "TEST PASSED" line. A test listed in tests/known_failures.txt (name, reason)
# still builds and runs; its failure is reported as KNOWN FAIL and does not stop the target.
KNOWN_FAILURES := tests/known_failures.txt
is_known = awk -v name=$(1) '!/^\#/ && $$1 == name {found = 1} END {exit !found}' $(KNOWN_FAILURES)

# The recipe of a unit test, also used by the included fragments for their own benches.
define unit_recipe
	@mkdir -p $(BUILD)/unit/$*
	@echo "== unit-$*"
	@$(VERILATOR) $(VL_TB_FLAGS) -f tb/unit/$*/files.f --top-module tb_$* \
	    -Mdir $(BUILD)/unit/$*/obj -o ../sim > $(BUILD)/unit/$*/build.log 2>&1 \
	    || { tail -40 $(BUILD)/unit/$*/build.log; echo "unit-$*: BUILD FAIL"; \
	         if $(call is_known,unit-$*); then echo "unit-$*: KNOWN FAIL"; exit 0; fi; exit 1; }
	@for s in $(UNIT_SEEDS); do \
	  log=$(BUILD)/unit/$*/seed$$s.log; \
	  $(BUILD)/unit/$*/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s +vec_dir=$(BUILD)/vectors \
	      > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	    tail -30 $$log; echo "unit-$* seed $$s: FAIL (rc=$$rc)"; \
	    if $(call is_known,unit-$*); then echo "unit-$*: KNOWN FAIL"; continue; fi; exit 1; fi; \
	  grep "TEST PASSED" $$log | sed -e "s/^/unit-$* seed $$s: /"; \
	done
endef

$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	$(unit_recipe)

# The validator test compares with vectors from the reference model's packer.
VECTORS := $(BUILD)/vectors/validate_trimmed.txt $(BUILD)/vectors/validate_full.txt
$(BUILD)/vectors/validate_%.txt: model/usp_image.py model/usp_isa.py rtl/include/%/usp_link_mask.vh
	@mkdir -p $(dir $@)
	$(PYTHON) model/usp_image.py vectors --mask-file rtl/include/$*/usp_link_mask.vh --seed 1 -o $@
unit-validate: $(VECTORS)

# top-tests: see tb/top/top.mk (random ones: tb/top/rand.mk); coverage: tb/coverage.mk;
# formal: formal/formal.mk; sigma-delta front end unit tests: tb/sdf/unit/units.mk
-include tb/top/top.mk
-include tb/coverage.mk
-include tb/top/rand.mk
-include formal/formal.mk
-include tests/mutants/mutants.mk
-include tb/sdf/unit/units.mk
-include tb/sdf/sdf.mk
-include tb/sdf/coverage.mk
-include $(foreach b,$(COMPANIONS),tb/$(b)/build.mk tb/$(b)/$(b).mk tb/$(b)/coverage.mk)

# ------------------------------------------------------------------ elab
elab:
	@mkdir -p $(BUILD)/elab
	@for m in $(MASKS); do \
	  echo "== yosys elaboration checks ($$m)"; \
	  MASK=$$m PDK_ROOT=$(PDK_ROOT) $(YOSYS) -q -l $(BUILD)/elab/$$m.log -c flow/elab.tcl || exit 1; \
	done
	@echo "== yosys elaboration checks (sdf)"
	@$(YOSYS) -q -l $(BUILD)/elab/sdf.log -c flow/sdf_elab.tcl
	@$(PYTHON) flow/report_cells.py $(BUILD)/elab
	@echo "elab: PASS"

clean:
	rm -rf $(BUILD)

# ------------------------------------------------------------------ sta-pre (not in CI)
# Pre-placement timing of data pins: the trimmed build mapped to IHP SG13G2 slow-corner cells
# (flow/sta_pre_synth.tcl) and timed by OpenSTA at 12.5 ns (flow/sta_pre.tcl). Prints the slack
# of the worst path and of the worst stage-D paths; fails on a missing report or negative slack.
STA_BUILD := $(BUILD)/sta-pre
sta-pre:
	@test -n "$(PDK_ROOT)" || { echo "sta-pre: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(STA_BUILD)
	@echo "== yosys synthesis for timing (trimmed)"
	@PDK_ROOT=$(PDK_ROOT) STA_OUT=$(STA_BUILD) $(YOSYS) -q -l $(STA_BUILD)/synth.log \
	    -c flow/sta_pre_synth.tcl || { echo "sta-pre: synthesis FAIL"; exit 1; }
	@echo "== opensta (slow corner)"
	@PDK_ROOT=$(PDK_ROOT) STA_NET=$(STA_BUILD)/usp_top.v $(STA) -no_init -exit flow/sta_pre.tcl \
	    > $(STA_BUILD)/sta.rpt 2>&1 || { tail -20 $(STA_BUILD)/sta.rpt; echo "sta-pre: FAIL"; exit 1; }
	@awk '/^== sta-pre: /{sub(/^== sta-pre: /, ""); name = $$0} \
	     /^Startpoint:/{from = $$2} /^Endpoint:/{to = $$2} \
	     / slack \(/{n++; printf "%-60s %9s ns  (%s -> %s)\n", name, $$1, from, to; if ($$1 < 0) bad = 1} \
	     END {if (n != 3) {print "sta-pre: expected 3 slack figures, found " n; exit 1} exit bad}' \
	    $(STA_BUILD)/sta.rpt || { echo "sta-pre: FAIL (see $(STA_BUILD)/sta.rpt)"; exit 1; }
	@echo "sta-pre: PASS"

# ------------------------------------------------------------------ pnr (release only, not in CI)
PNR_CORES ?= $(JOBS)
PNR_RUN   := $(BUILD)/pnr
.PHONY: pnr pnr-report
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_RUN)
	$(MAKE) -C $(PNR_RUN) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
	    REPO_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES) WORK_HOME=$(CURDIR)/$(PNR_RUN)
	$(PYTHON) flow/report_pnr.py $(PNR_RUN)

# Figures and sign-off checks of an existing run only.
pnr-report:
	$(PYTHON) flow/report_pnr.py $(PNR_RUN)

# gl-test, gl-xreset: see tb/gl/gl.mk
include tb/gl/gl.mk
# sdf-gl-test, sdf-gl-xreset: see tb/sdf/gl/gl.mk
-include tb/sdf/gl/gl.mk

# ------------------------------------------------------------------ sdf synthesis and timing
# sdf-synth: the stock flow's synthesis of sdf_top (two cores) and its cell count;
# sdf-sta: OpenSTA on that netlist before placement, ideal clocks, data pins only: setup at the
# slow corner, hold of the port paths at the fast corner, and the skew bound of each channel's
# clock and data pins (flow/sdf/constraint.sdc); fails on a warning or a negative setup slack.
.PHONY: sdf-synth sdf-sta
STA          ?= sta
SDF_SYNTH    := $(BUILD)/sdf_synth
SDF_PLATFORM := ihp-sg13g2
SDF_NETLIST  := $(SDF_SYNTH)/results/$(SDF_PLATFORM)/sdf_top/base/1_2_yosys.v
SDF_STAT     := $(SDF_SYNTH)/reports/$(SDF_PLATFORM)/sdf_top/base/synth_stat.txt
SDF_SLOW_LIB  = $(FLOW_HOME)/platforms/$(SDF_PLATFORM)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SDF_FAST_LIB  = $(FLOW_HOME)/platforms/$(SDF_PLATFORM)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
# The netlist depends on the RTL and the flow settings: a change removes the old run first, so
# an old netlist is never reused (the gate-level checks of tb/sdf/gl/gl.mk take it too).
$(SDF_NETLIST): $(SDF_SRC) rtl/sdf/sdf.f flow/sdf/config.mk flow/sdf/constraint.sdc
	@test -n "$(FLOW_HOME)" || { echo "sdf-synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SDF_SYNTH)
	@mkdir -p $(SDF_SYNTH)
	$(MAKE) -C $(SDF_SYNTH) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/sdf/config.mk \
	    REPO_ROOT=$(CURDIR) NUM_CORES=2 WORK_HOME=$(CURDIR)/$(SDF_SYNTH) synth
	@test -s $@ || { echo "sdf-synth: no netlist $@"; exit 1; }

sdf-synth: $(SDF_NETLIST)
	@cells=$$(awk '/^ +[0-9]+ +[^ ]+ +cells$$/ {print $$1}' $(SDF_STAT) | tail -1); \
	  bufs=$$(awk '/^ +[0-9]+ +[^ ]+ +sg13g2_buf_/ {n += $$1} END {print n + 0}' $(SDF_STAT)); \
	  flops=$$(awk '/^ +[0-9]+ +[^ ]+ +sg13g2_s?dfr/ {n += $$1} END {print n + 0}' $(SDF_STAT)); \
	  area=$$(awk '/Chip area/ {print $$NF}' $(SDF_STAT) | tail -1); \
	  test -n "$$cells" -a -n "$$area" \
	    || { echo "sdf-synth: no cell count in $(SDF_STAT)"; exit 1; }; \
	  echo "sdf-synth: sdf_top $$cells cells ($$bufs buffers, $$flops flops), $$area um2;" \
	    "$$((cells - bufs)) cells without the buffers (see flow/sdf/config.mk)"

sdf-sta: sdf-synth
	@NETLIST=$(SDF_NETLIST) LIBERTY=$(SDF_SLOW_LIB) LIBERTY_FAST=$(SDF_FAST_LIB) \
	    $(STA) -no_splash -exit flow/sdf/sta.tcl > $(SDF_SYNTH)/sta.log 2>&1 \
	    || { tail -20 $(SDF_SYNTH)/sta.log; echo "sdf-sta: FAIL"; exit 1; }
	@sed -n '/== worst setup path/,/== worst hold path/p' $(SDF_SYNTH)/sta.log | head -120
	@! grep -E '^(Warning|Error)' $(SDF_SYNTH)/sta.log \
	    || { echo "sdf-sta: FAIL (the warnings above)"; exit 1; }
	@test "$$(grep -c '^sdf-sta: worst' $(SDF_SYNTH)/sta.log)" -eq 4 \
	    || { echo "sdf-sta: not every slack line"; exit 1; }
	@sed -n '/== skew bound paths/,/^sdf-sta: /{/^sdf-sta: /!p}' $(SDF_SYNTH)/sta.log
	@grep "^sdf-sta: worst" $(SDF_SYNTH)/sta.log

# ------------------------------------------------------------------ sdf layout (release only, not in CI)
# sdf-pnr: the stock flow takes sdf_top to a routed, extracted layout (SDF_PNR_CORES cores) and
# flow/report_pnr.py checks its sign-off figures; sdf-pnr-report checks an existing run alone.
.PHONY: sdf-pnr sdf-pnr-report
SDF_PNR_CORES ?= $(JOBS)
SDF_PNR_RUN   := $(BUILD)/sdf_pnr
sdf-pnr:
	@test -n "$(FLOW_HOME)" || { echo "sdf-pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SDF_PNR_RUN)
	$(MAKE) -C $(SDF_PNR_RUN) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/sdf/config.mk \
	    REPO_ROOT=$(CURDIR) NUM_CORES=$(SDF_PNR_CORES) WORK_HOME=$(CURDIR)/$(SDF_PNR_RUN)
	$(PYTHON) flow/report_pnr.py $(SDF_PNR_RUN) sdf_top

sdf-pnr-report:
	$(PYTHON) flow/report_pnr.py $(SDF_PNR_RUN) sdf_top
