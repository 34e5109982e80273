# Coverage (included by the Makefile). Every unit test (seeds of UNIT_SEEDS) and every top test
# of tb/top/tests.txt on both link masks run in Verilator builds with line and user coverage;
# verilator_coverage merges the data and tb/coverage_report.py measures the line and branch
# points of rtl/*.v against the goal, applies tb/coverage_exclusions.txt and checks the test
# plan's cover points (tb/top/tb_top_cover.sv). Output: build/coverage/.

COV_DIR        := $(BUILD)/coverage
# Line coverage (each if/else, case item and ?: arm is its own point: lines and branches) and
# the cover properties. The C++ is compiled unoptimized: the runs are short, the builds are not.
COV_FLAGS      := --coverage-line --coverage-user \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COV_GOAL       ?= 90
COV_UNITS      := $(UNIT_TESTS)
COV_TOP_MASKS  := trimmed full
COV_EXCLUSIONS := tb/coverage_exclusions.txt
COV_REPORT     := tb/coverage_report.py
COV_TESTPLAN   := doc/testplan.rst
COV_INPUTS     := $(COV_EXCLUSIONS) $(COV_REPORT) $(COV_TESTPLAN) tb/top/tb_top_cover.sv \
                  tb/top/tb_top_sva.sv $(TOP_LIST) $(RTL_SRC) \
                  $(foreach u,$(COV_UNITS),tb/unit/$(u)/files.f)
COV_UNIT_DATS  := $(foreach u,$(COV_UNITS),$(foreach s,$(UNIT_SEEDS),\
                    $(COV_DIR)/dat/unit-$(u)-s$(s).dat))
COV_TOP_DATS   := $(foreach m,$(COV_TOP_MASKS),$(foreach t,$(TOP_TESTS),\
                    $(COV_DIR)/dat/top-$(m)-$(t).dat))
COV_UNIT_SIMS  := $(foreach u,$(COV_UNITS),$(COV_DIR)/unit/$(u)/sim)
COV_TOP_SIMS   := $(foreach m,$(COV_TOP_MASKS),$(COV_DIR)/top/$(m)/sim)
COV_VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage coverage-inputs coverage-builds coverage-runs coverage-report

coverage:
	@$(MAKE) --no-print-directory coverage-inputs
	@$(MAKE) --no-print-directory $(VECTORS) top-cases
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-builds
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-runs
	@$(MAKE) --no-print-directory coverage-report

coverage-inputs:
	@missing=0; for f in $(COV_INPUTS); do \
	  [ -f $$f ] || { echo "coverage: missing input $$f"; missing=1; }; done; \
	[ -n "$(TOP_TESTS)" ] || { echo "coverage: no top tests in $(TOP_LIST)"; missing=1; }; \
	for f in $(RTL_SRC); do grep -qx "$$f" rtl/usp_trimmed.f || \
	  { echo "coverage: $$f is not in rtl/usp_trimmed.f"; missing=1; }; done; \
	exit $$missing

coverage-builds: $(COV_UNIT_SIMS) $(COV_TOP_SIMS)

coverage-runs: $(COV_UNIT_DATS) $(COV_TOP_DATS)

# Unit builds: the unit test's file list, the Makefile's test flags plus coverage. A handful of
# C++ jobs each, since make runs the builds side by side. Verilator skips a build whose inputs
# did not change without touching the binary, hence the touch.
COV_INCLUDES   := $(wildcard rtl/include/*.vh rtl/include/*/*.vh)
$(foreach u,$(COV_UNITS),$(eval $(COV_DIR)/unit/$(u)/sim: \
  $(filter-out +%,$(shell cat tb/unit/$(u)/files.f 2>/dev/null))))
$(COV_DIR)/unit/%/sim: tb/unit/%/files.f $(COV_INCLUDES) $(wildcard tb/unit/*/*.svh) tb/coverage.mk
	@mkdir -p $(COV_DIR)/unit/$*
	@echo "== coverage build unit-$*"
	@$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) -j 2 -f tb/unit/$*/files.f --top-module tb_$* \
	    -Mdir $(COV_DIR)/unit/$*/obj -o ../sim > $(COV_DIR)/unit/$*/build.log 2>&1 \
	    || { tail -40 $(COV_DIR)/unit/$*/build.log; echo "coverage unit-$*: BUILD FAIL"; exit 1; }
	@touch $@

# Top builds: as tb/top/top.mk (bound checkers and cover points on), plus coverage.
$(COV_DIR)/top/%/sim: $(RTL_SRC) rtl/usp_%.f $(TOP_TB_FILES) $(TOP_SVA_DEPS) \
    tb/top/tb_top_cover.sv tb/coverage.mk
	@mkdir -p $(COV_DIR)/top/$*
	@echo "== coverage build tb_top ($*)"
	@$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) --timescale 1ns/1ps -f rtl/usp_$*.f +incdir+tb/top \
	    +define+USP_TB_SVA $(if $(filter full,$*),+define+USP_TB_FULL) \
	    $(TOP_SVA_CHECKERS) $(TOP_TB_FILES) --top-module tb_top \
	    -Mdir $(COV_DIR)/top/$*/obj -o ../sim > $(COV_DIR)/top/$*/build.log 2>&1 \
	    || { tail -40 $(COV_DIR)/top/$*/build.log; echo "coverage tb_top ($*): BUILD FAIL"; exit 1; }
	@touch $@

# Unit runs: same plusargs and seeds as unit-<name>; pass needs exit 0 and "TEST PASSED".
# A test of tests/known_failures.txt that fails contributes no data and does not stop the target.
$(foreach u,$(COV_UNITS),$(foreach s,$(UNIT_SEEDS),\
  $(eval $(COV_DIR)/dat/unit-$(u)-s$(s).dat: $(COV_DIR)/unit/$(u)/sim)))
$(foreach m,$(COV_TOP_MASKS),$(foreach t,$(TOP_TESTS),\
  $(eval $(COV_DIR)/dat/top-$(m)-$(t).dat: $(COV_DIR)/top/$(m)/sim \
    $(BUILD)/cases/$(shell $(call top_line,$(t)) | awk '{print $$2}')/case.txt)))
$(foreach s,$(UNIT_SEEDS),$(eval $(COV_DIR)/dat/unit-validate-s$(s).dat: $(VECTORS)))
$(COV_DIR)/dat/unit-%.dat:
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/log
	@u=$$(echo $* | sed -e 's/-s[0-9]*$$//'); s=$$(echo $* | sed -e 's/^.*-s//'); \
	log=$(COV_DIR)/log/unit-$*.log; rm -f $@ $@.tmp; \
	$(COV_DIR)/unit/$$u/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s \
	    +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log || [ ! -s $@.tmp ]; then \
	  tail -20 $$log; echo "coverage unit-$$u seed $$s: FAIL (rc=$$rc)"; \
	  if $(call is_known,unit-$$u); then echo "unit-$$u: KNOWN FAIL, no data"; \
	    echo "# SystemC::Coverage-3" > $@; exit 0; fi; exit 1; fi; \
	mv $@.tmp $@; echo "coverage unit-$$u seed $$s: $$(grep 'TEST PASSED' $$log)"

# Top runs: the plusargs of tests.txt, as top-run/<mask>/<test> in tb/top/top.mk.
$(COV_DIR)/dat/top-%.dat: $(TOP_LIST) | top-cases
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/log
	@m=$(word 1,$(subst -, ,$*)); t=$$(echo $* | sed -e 's/^[a-z]*-//'); \
	$(top_parse); \
	log=$(COV_DIR)/log/top-$*.log; rm -f $@ $@.tmp; \
	$(COV_DIR)/top/$$m/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +test=$$t \
	    +case=$(BUILD)/cases/$$c +dump=$(COV_DIR)/log/top-$*.dump $$args \
	    +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log || [ ! -s $@.tmp ]; then \
	  tail -20 $$log; echo "coverage top $$m $$t: FAIL (rc=$$rc)"; exit 1; fi; \
	mv $@.tmp $@; echo "coverage top $$m $$t: $$(grep 'TEST PASSED' $$log)"

# Merge with verilator_coverage, annotate the sources, then measure and check.
coverage-report: coverage-inputs
	@for f in $(COV_UNIT_DATS) $(COV_TOP_DATS); do \
	  [ -f $$f ] || { echo "coverage: missing data $$f"; exit 1; }; done
	@$(COV_VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_UNIT_DATS) $(COV_TOP_DATS) \
	    > $(COV_DIR)/merge.log 2>&1 || { cat $(COV_DIR)/merge.log; exit 1; }
	@rm -rf $(COV_DIR)/annotate
	@$(COV_VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-points \
	    $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log 2>&1 \
	    || { cat $(COV_DIR)/annotate.log; exit 1; }
	@$(PYTHON) $(COV_REPORT) --dat $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	    --testplan $(COV_TESTPLAN) --goal $(COV_GOAL) --uncovered $(COV_DIR)/uncovered.txt \
	    --rtl $(RTL_SRC) | tee $(COV_DIR)/report.txt; exit $${PIPESTATUS[0]}
	@echo "coverage: PASS (report $(COV_DIR)/report.txt, annotated sources $(COV_DIR)/annotate)"
