# Band-energy alarm tests (included by the Makefile; hooked as `test: bea-tests`): the model's
# pytest suite (also a prerequisite of model-test), the unit tests of tb/bea/unit/<unit>/ with
# the Makefile's unit-test recipe, the top-level tests of tb/bea/top/tests.txt (one Verilator
# build with the bound checkers, one Icarus build of the plain bench) and the system tests of
# tb/sys/tests.txt (engine, its memory, sensor and tick models, bea_top on the tap). Every top and
# system run's record is judged by model/bea/bea_check.py against the model and the test's figures.

BEA_BUILD      := $(BUILD)/bea
BEA_JOBS       ?= 2
BEA_LIST       := tb/bea/top/tests.txt
BEA_FILELIST   := rtl/bea/bea.f
BEA_RTL_SRC    := $(wildcard rtl/bea/*.v rtl/bea/include/*.vh)
BEA_TB_FILES   := tb/bea/top/bea_tb_src.sv tb/bea/top/bea_tb_axiw.sv tb/bea/top/bea_tb_axmon.sv \
                  tb/bea/top/bea_tb_apb.sv tb/bea/top/bea_tb_wdog.sv tb/bea/top/tb_bea_top.sv
BEA_SVA_FILES  := tb/checkers/bea_apb_chk.sv tb/checkers/bea_stream_chk.sv tb/checkers/bea_tap_ref.sv \
                  tb/checkers/bea_tap_chk.sv tb/checkers/bea_core_chk.sv \
                  tb/bea/top/tb_bea_top_sva.sv
BEA_VL_FLAGS   := --binary --timing --assert -j $(BEA_JOBS) --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
                  --timescale 1ns/1ps
BEA_MODEL_SRC  := $(wildcard model/bea/*.py)
BEA_UNIT_TESTS := bea_rst_sync bea_ram bea_in bea_axitap bea_energy bea_avg bea_avg_clr bea_level bea_mem \
                  bea_regs
BEA_TESTS      := $(shell sed -e 's/\#.*//' $(BEA_LIST) 2>/dev/null | awk 'NF{print $$1}')
BEA_VL_TESTS   := $(shell sed -e 's/\#.*//' $(BEA_LIST) 2>/dev/null | awk 'NF && $$4 ~ /vl/ && $$4 !~ /^ivl$$/ {print $$1}')
BEA_IVL_TESTS  := $(shell sed -e 's/\#.*//' $(BEA_LIST) 2>/dev/null | awk 'NF && $$4 ~ /ivl/ {print $$1}')
BEA_RUNS       := $(addprefix bea-top-run/vl/,$(BEA_VL_TESTS)) \
                  $(addprefix bea-top-run/ivl/,$(BEA_IVL_TESTS))

# shell fragment: from test name $$t set r (recipe), s (seed), figs (scoreboard figures)
bea_parse = line=$$(sed -e 's/\#.*//' $(BEA_LIST) | awk -v t=$$t '$$1==t'); \
	r=$$(echo "$$line" | awk '{print $$2}'); s=$$(echo "$$line" | awk '{print $$3}'); \
	figs=$$(echo "$$line" | awk '{for (i = 5; i <= NF; i++) printf "--expect %s ", $$i}')

.PHONY: bea-tests bea-model-test bea-unit-tests bea-top-tests bea-top-build bea-top-cases \
        bea-top-cmp $(BEA_RUNS) $(addprefix unit-,$(BEA_UNIT_TESTS))

test: bea-tests
model-test: bea-model-test

bea-tests: bea-model-test
	@$(MAKE) --no-print-directory bea-unit-tests
	@$(MAKE) --no-print-directory bea-top-tests
	@$(MAKE) --no-print-directory bea-sys-tests
	@echo "bea-tests: PASS"

bea-model-test:
	$(PYTHON) -m pytest -q -s model/bea/tests

bea-unit-tests:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix unit-,$(BEA_UNIT_TESTS))

$(addprefix unit-,$(BEA_UNIT_TESTS)): unit-%:
	$(subst tb/unit/,tb/bea/unit/,$(unit_recipe))

bea-top-tests:
	@$(MAKE) --no-print-directory bea-top-build bea-top-cases
	@$(MAKE) --no-print-directory -j$(JOBS) $(BEA_RUNS)
	@$(MAKE) --no-print-directory bea-top-cmp
	@echo "bea-top-tests: PASS"

# A test run by both simulators leaves the same record.
BEA_BOTH := $(filter $(BEA_VL_TESTS),$(BEA_IVL_TESTS))
bea-top-cmp:
	@for t in $(BEA_BOTH); do \
	  cmp -s $(BEA_BUILD)/vl/$$t.rec $(BEA_BUILD)/ivl/$$t.rec \
	    || { echo "top bea cmp $$t: Verilator and Icarus records differ"; exit 1; }; \
	  echo "top bea cmp $$t: verilator == icarus ($$(wc -l < $(BEA_BUILD)/vl/$$t.rec) lines)"; \
	done

bea-top-build: $(BEA_BUILD)/vl/sim $(if $(BEA_IVL_TESTS),$(BEA_BUILD)/ivl/sim.vvp)

bea-top-cases: $(addprefix $(BEA_BUILD)/cases/,$(addsuffix /ops.txt,$(BEA_TESTS)))

$(BEA_BUILD)/cases/%/ops.txt: $(BEA_MODEL_SRC) $(BEA_LIST)
	@mkdir -p $(dir $@)
	@t=$*; $(bea_parse); $(PYTHON) model/bea/bea_cases.py $$r $$s $(BEA_BUILD)/cases/$*

# Verilator: assertions on (bound checkers), random initial state.
$(BEA_BUILD)/vl/sim: $(BEA_RTL_SRC) $(BEA_FILELIST) $(BEA_TB_FILES) $(BEA_SVA_FILES) tb/bea/bea.mk
	@mkdir -p $(BEA_BUILD)/vl
	@echo "== verilator tb_bea_top"
	@$(VERILATOR) $(BEA_VL_FLAGS) -f $(BEA_FILELIST) +define+BEA_TB_SVA $(BEA_SVA_FILES) \
	    $(BEA_TB_FILES) --top-module tb_bea_top -Mdir $(BEA_BUILD)/vl/obj -o ../sim \
	    > $(BEA_BUILD)/vl/build.log 2>&1 \
	    || { tail -40 $(BEA_BUILD)/vl/build.log; echo "tb_bea_top (verilator): BUILD FAIL"; exit 1; }
	@touch $@

# Icarus 13: the plain bench without the bound checkers.
$(BEA_BUILD)/ivl/sim.vvp: $(BEA_RTL_SRC) $(BEA_FILELIST) $(BEA_TB_FILES) tb/bea/bea.mk
	@mkdir -p $(BEA_BUILD)/ivl
	@echo "== iverilog tb_bea_top"
	@grep -v '^//' $(BEA_FILELIST) > $(BEA_BUILD)/ivl/files.f
	@$(IVERILOG) -g2012 -o $@ -c $(BEA_BUILD)/ivl/files.f -s tb_bea_top $(BEA_TB_FILES) \
	    > $(BEA_BUILD)/ivl/build.log 2>&1 \
	    || { tail -40 $(BEA_BUILD)/ivl/build.log; echo "tb_bea_top (icarus): BUILD FAIL"; exit 1; }

$(filter bea-top-run/vl/%,$(BEA_RUNS)): $(BEA_BUILD)/vl/sim
$(filter bea-top-run/ivl/%,$(BEA_RUNS)): $(BEA_BUILD)/ivl/sim.vvp
$(BEA_RUNS): | bea-top-cases

# bea-top-run/<sim>/<test>: the bench must end with "SIM DONE", then the scoreboard must print
# "TEST PASSED" with every figure of the test met. A test listed in tests/known_failures.txt as
# bea-top-<test> still runs; its failure is reported as KNOWN FAIL.
$(BEA_RUNS): bea-top-run/%:
	@sim=$(word 1,$(subst /, ,$*)); t=$(word 2,$(subst /, ,$*)); \
	$(bea_parse); \
	dir=$(BEA_BUILD)/$$sim; log=$$dir/$$t.log; rec=$$dir/$$t.rec; chk=$$dir/$$t.check; \
	rm -f $$rec $$chk; \
	if [ $$sim = vl ]; then \
	  $$dir/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s +case=$(BEA_BUILD)/cases/$$t \
	      +record=$$rec > $$log 2>&1; rc=$$?; \
	else \
	  $(VVP) -n $$dir/sim.vvp +seed=$$s +case=$(BEA_BUILD)/cases/$$t +record=$$rec \
	      > $$log 2>&1; rc=$$?; \
	fi; \
	if [ $$rc -eq 0 ] && grep -q "SIM DONE" $$log && ! grep -q "%Error" $$log; then \
	  $(PYTHON) model/bea/bea_check.py $$rec --test $$t $$figs > $$chk 2>&1; rc=$$?; \
	else rc=1; tail -20 $$log; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$chk 2>/dev/null; then \
	  tail -12 $$chk 2>/dev/null; echo "top bea $$sim $$t: FAIL"; \
	  if $(call is_known,bea-top-$$t); then echo "top bea $$sim $$t: KNOWN FAIL"; exit 0; fi; \
	  exit 1; fi; \
	echo "top bea $$sim $$t: $$(grep 'TEST PASSED' $$chk) ($$(grep -o 'checks=[0-9]*' $$log) in the bench)"

-include tb/sys/sys.mk
