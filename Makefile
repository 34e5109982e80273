# ubiety-spectra build: lint, test, elab. Every simulation builds in its own folder under build/.
# Unit tests live in tb/unit/<name>/ (tb_<name>.sv, files.f); top tests in tb/top/.

SHELL        := /bin/bash
PYTHON       ?= python3
VERILATOR    ?= verilator
IVERILOG     ?= iverilog
VVP          ?= vvp
YOSYS        ?= yosys
SLANG        ?= slang
VERIBLE_FMT  ?= verible-verilog-format
BUILD        := build
JOBS         ?= $(shell nproc)
export TMPDIR ?= /tmp

# Verilator builds for tests: assertions on, random initial state, timing for the testbenches.
VL_TB_FLAGS  := --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
                -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM
VL_RUN_FLAGS := +verilator+rand+reset+2

UNIT_TESTS   := rst_sync mem rf xbar mac alu seq banks axi_rd axi_wr validate loader ctrl
UNIT_SEEDS   := 1 2
TOP_TESTS    := $(shell cat tb/top/tests.txt 2>/dev/null | sed -e 's/\#.*//' | awk 'NF{print $$1}')
MASKS        := trimmed full

RTL_SRC      := $(wildcard rtl/*.v)
TB_SRC       := $(shell find tb -name '*.sv' -o -name '*.svh' 2>/dev/null)

.PHONY: all setup lint test elab model-test unit-tests top-tests clean \
        $(addprefix unit-,$(UNIT_TESTS))

all: lint test elab

setup:
	$(PYTHON) -m pip install -r model/requirements.txt

# ------------------------------------------------------------------ lint
lint:
	@for m in $(MASKS); do \
	  echo "== verilator -Wall ($$m)"; \
	  $(VERILATOR) --lint-only -Wall -f rtl/usp_$$m.f --top-module usp_top || exit 1; \
	  echo "== slang ($$m)"; \
	  $(SLANG) -f rtl/usp_$$m.f --top usp_top -Weverything \
	      -Wno-unused-but-set-variable || exit 1; \
	done
	@echo "== verible-verilog-format --verify"
	@$(VERIBLE_FMT) --verify $(RTL_SRC) $(wildcard rtl/include/*.vh rtl/include/*/*.vh) $(TB_SRC)
	@echo "lint: PASS"

# ------------------------------------------------------------------ test
test: model-test unit-tests top-tests
	@echo "test: PASS"

model-test:
	$(PYTHON) -m pytest -q model/tests

unit-tests: $(addprefix unit-,$(UNIT_TESTS))

# unit-<name>: build tb/unit/<name> with Verilator and run every seed; pass needs exit 0 and
# the testbench's "TEST PASSED" line.
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VL_TB_FLAGS) -f tb/unit/$*/files.f --top-module tb_$* \
	    -Mdir $(BUILD)/unit/$*/obj -o ../sim > $(BUILD)/unit/$*/build.log 2>&1 \
	    || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@for s in $(UNIT_SEEDS); do \
	  log=$(BUILD)/unit/$*/seed$$s.log; \
	  $(BUILD)/unit/$*/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	    tail -30 $$log; echo "unit-$* seed $$s: FAIL (rc=$$rc)"; exit 1; fi; \
	  grep "TEST PASSED" $$log | sed -e "s/^/unit-$* seed $$s: /"; \
	done

# top-tests: see tb/top/top.mk
-include tb/top/top.mk

# ------------------------------------------------------------------ elab
elab:
	@mkdir -p $(BUILD)/elab
	@for m in $(MASKS); do \
	  echo "== yosys elaboration checks ($$m)"; \
	  MASK=$$m PDK_ROOT=$(PDK_ROOT) $(YOSYS) -q -l $(BUILD)/elab/$$m.log -c flow/elab.tcl || exit 1; \
	  grep -A3 "cells" $(BUILD)/elab/$$m.cells.txt | head -4; \
	done
	@echo "elab: PASS"

clean:
	rm -rf $(BUILD)
