# Coverage of the band-energy alarm, included by the Makefile (hooked as coverage:
# coverage-bea). The bea unit tests (BEA_COV_UNITS, seeds of UNIT_SEEDS) and the Verilator top
# tests of tb/bea/top/tests.txt run in builds with line and user coverage; a run counts only
# when it passes (bench and scoreboard). verilator_coverage merges the data and
# tb/coverage_report.py measures the line and branch points of rtl/bea/*.v against COV_GOAL,
# with the exclusions of tb/bea/coverage_exclusions.txt, and checks the cover points of the
# band-energy alarm test plan (bea_top_cover). Output: build/coverage/bea/.

BEA_COV_DIR       := $(COV_DIR)/bea
BEA_COV_RTL       := $(wildcard rtl/bea/*.v)
BEA_COV_EXCL      := tb/bea/coverage_exclusions.txt
BEA_COV_PLAN      := doc/bea_testplan.rst
# bea_avg_clr is the bea_avg bench with one more kind of MAXCLR traffic (same lines).
BEA_COV_UNITS     := $(filter-out bea_avg_clr,$(BEA_UNIT_TESTS))
BEA_COV_INPUTS    := $(BEA_COV_EXCL) $(COV_REPORT) $(BEA_COV_PLAN) $(BEA_LIST) $(BEA_FILELIST) \
                     $(BEA_COV_RTL) tb/bea/top/bea_top_cover.sv \
                     $(foreach u,$(BEA_COV_UNITS),tb/bea/unit/$(u)/files.f)
BEA_COV_UNIT_DATS := $(foreach u,$(BEA_COV_UNITS),$(foreach s,$(UNIT_SEEDS),\
                       $(BEA_COV_DIR)/dat/unit-$(u)-s$(s).dat))
BEA_COV_TOP_DATS  := $(foreach t,$(BEA_VL_TESTS),$(BEA_COV_DIR)/dat/top-$(t).dat)
BEA_COV_UNIT_SIMS := $(foreach u,$(BEA_COV_UNITS),$(BEA_COV_DIR)/unit/$(u)/sim)

.PHONY: coverage-bea coverage-bea-inputs coverage-bea-builds coverage-bea-runs \
        coverage-bea-report

coverage: coverage-bea

coverage-bea:
	@$(MAKE) --no-print-directory coverage-bea-inputs
	@$(MAKE) --no-print-directory bea-top-cases
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-bea-builds
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-bea-runs
	@$(MAKE) --no-print-directory coverage-bea-report

coverage-bea-inputs:
	@missing=0; for f in $(BEA_COV_INPUTS); do \
	  [ -f $$f ] || { echo "coverage-bea: missing input $$f"; missing=1; }; done; \
	[ -n "$(BEA_VL_TESTS)" ] || { echo "coverage-bea: no Verilator top tests in $(BEA_LIST)"; \
	  missing=1; }; \
	for f in $(BEA_COV_RTL); do grep -qx "$$f" $(BEA_FILELIST) || \
	  { echo "coverage-bea: $$f is not in $(BEA_FILELIST)"; missing=1; }; done; \
	exit $$missing

coverage-bea-builds: $(BEA_COV_UNIT_SIMS) $(BEA_COV_DIR)/top/sim

coverage-bea-runs: $(BEA_COV_UNIT_DATS) $(BEA_COV_TOP_DATS)

# Unit builds: the unit test's file list, the Makefile's test flags plus coverage.
$(foreach u,$(BEA_COV_UNITS),$(eval $(BEA_COV_DIR)/unit/$(u)/sim: \
  $(filter-out +%,$(shell cat tb/bea/unit/$(u)/files.f 2>/dev/null))))
$(BEA_COV_DIR)/unit/%/sim: tb/bea/unit/%/files.f $(wildcard rtl/bea/include/*.vh) \
    tb/bea/unit/bea_unit.svh tb/bea/coverage.mk
	@mkdir -p $(BEA_COV_DIR)/unit/$*
	@echo "== coverage build unit-$*"
	@$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) -j 2 -f tb/bea/unit/$*/files.f --top-module tb_$* \
	    -Mdir $(BEA_COV_DIR)/unit/$*/obj -o ../sim > $(BEA_COV_DIR)/unit/$*/build.log 2>&1 \
	    || { tail -40 $(BEA_COV_DIR)/unit/$*/build.log; echo "coverage unit-$*: BUILD FAIL"; exit 1; }
	@touch $@

# Top build: as tb/bea/bea.mk (bound checkers on), plus coverage and the cover points.
$(BEA_COV_DIR)/top/sim: $(BEA_RTL_SRC) $(BEA_FILELIST) $(BEA_TB_FILES) $(BEA_SVA_FILES) \
    tb/bea/top/bea_top_cover.sv tb/bea/coverage.mk
	@mkdir -p $(BEA_COV_DIR)/top
	@echo "== coverage build tb_bea_top"
	@$(VERILATOR) $(BEA_VL_FLAGS) $(COV_FLAGS) -f $(BEA_FILELIST) +define+BEA_TB_SVA \
	    $(BEA_SVA_FILES) tb/bea/top/bea_top_cover.sv $(BEA_TB_FILES) --top-module tb_bea_top \
	    -Mdir $(BEA_COV_DIR)/top/obj -o ../sim > $(BEA_COV_DIR)/top/build.log 2>&1 \
	    || { tail -40 $(BEA_COV_DIR)/top/build.log; echo "coverage tb_bea_top: BUILD FAIL"; exit 1; }
	@touch $@

# Unit runs: same plusargs and seeds as unit-<name>; pass needs exit 0 and "TEST PASSED".
# A test of tests/known_failures.txt that fails contributes no data and does not stop the target.
$(foreach u,$(BEA_COV_UNITS),$(foreach s,$(UNIT_SEEDS),\
  $(eval $(BEA_COV_DIR)/dat/unit-$(u)-s$(s).dat: $(BEA_COV_DIR)/unit/$(u)/sim)))
$(BEA_COV_DIR)/dat/unit-%.dat:
	@mkdir -p $(BEA_COV_DIR)/dat $(BEA_COV_DIR)/log
	@u=$$(echo $* | sed -e 's/-s[0-9]*$$//'); s=$$(echo $* | sed -e 's/^.*-s//'); \
	log=$(BEA_COV_DIR)/log/unit-$*.log; rm -f $@ $@.tmp; \
	$(BEA_COV_DIR)/unit/$$u/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s \
	    +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log || [ ! -s $@.tmp ]; then \
	  tail -20 $$log; echo "coverage unit-$$u seed $$s: FAIL (rc=$$rc)"; \
	  if $(call is_known,unit-$$u); then echo "unit-$$u: KNOWN FAIL, no data"; \
	    echo "# SystemC::Coverage-3" > $@; exit 0; fi; exit 1; fi; \
	mv $@.tmp $@; echo "coverage unit-$$u seed $$s: $$(grep 'TEST PASSED' $$log)"

# Top runs: the test's seed and case, then the scoreboard with the test's figures, as
# bea-top-run/vl/<test> in tb/bea/bea.mk.
$(BEA_COV_TOP_DATS): $(BEA_COV_DIR)/top/sim $(BEA_LIST) | bea-top-cases
$(BEA_COV_DIR)/dat/top-%.dat:
	@mkdir -p $(BEA_COV_DIR)/dat $(BEA_COV_DIR)/log
	@t=$*; $(bea_parse); \
	log=$(BEA_COV_DIR)/log/top-$*.log; rec=$(BEA_COV_DIR)/log/top-$*.rec; \
	chk=$(BEA_COV_DIR)/log/top-$*.check; rm -f $@ $@.tmp $$rec $$chk; \
	$(BEA_COV_DIR)/top/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s \
	    +case=$(BEA_BUILD)/cases/$$t +record=$$rec +verilator+coverage+file+$@.tmp \
	    > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "SIM DONE" $$log && ! grep -q "%Error" $$log; then \
	  $(PYTHON) model/bea/bea_check.py $$rec --test $$t $$figs > $$chk 2>&1; rc=$$?; \
	else rc=1; tail -20 $$log; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$chk 2>/dev/null || [ ! -s $@.tmp ]; then \
	  tail -12 $$chk 2>/dev/null; echo "coverage top bea $$t: FAIL"; \
	  if $(call is_known,bea-top-$$t); then echo "bea-top-$$t: KNOWN FAIL, no data"; \
	    echo "# SystemC::Coverage-3" > $@; exit 0; fi; exit 1; fi; \
	mv $@.tmp $@; echo "coverage top bea $$t: $$(grep 'TEST PASSED' $$chk | cut -c1-60)"

# Merge, annotate, then measure rtl/bea/*.v and the cover points, and check.
coverage-bea-report: coverage-bea-inputs
	@for f in $(BEA_COV_UNIT_DATS) $(BEA_COV_TOP_DATS); do \
	  [ -f $$f ] || { echo "coverage-bea: missing data $$f"; exit 1; }; done
	@$(COV_VERILATOR_COVERAGE) --write $(BEA_COV_DIR)/merged.dat $(BEA_COV_UNIT_DATS) \
	    $(BEA_COV_TOP_DATS) > $(BEA_COV_DIR)/merge.log 2>&1 \
	    || { cat $(BEA_COV_DIR)/merge.log; exit 1; }
	@rm -rf $(BEA_COV_DIR)/annotate
	@$(COV_VERILATOR_COVERAGE) --annotate $(BEA_COV_DIR)/annotate --annotate-points \
	    $(BEA_COV_DIR)/merged.dat > $(BEA_COV_DIR)/annotate.log 2>&1 \
	    || { cat $(BEA_COV_DIR)/annotate.log; exit 1; }
	@$(PYTHON) $(COV_REPORT) --dat $(BEA_COV_DIR)/merged.dat --exclusions $(BEA_COV_EXCL) \
	    --goal $(COV_GOAL) --uncovered $(BEA_COV_DIR)/uncovered.txt --rtl $(BEA_COV_RTL) \
	    --testplan $(BEA_COV_PLAN) --cover-module bea_top_cover \
	    | tee $(BEA_COV_DIR)/report.txt; exit $${PIPESTATUS[0]}
	@echo "coverage-bea: PASS (report $(BEA_COV_DIR)/report.txt)"
