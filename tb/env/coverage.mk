# Coverage of the envelope demodulator, included by the Makefile after tb/env/env.mk (make
# coverage runs coverage-env). The env unit tests (ENV_UNIT_TESTS, seeds of UNIT_SEEDS) and the
# Verilator top tests of tb/env/top/tests.txt run in builds with line and user coverage; a run
# counts only when it passes (bench and scoreboard). verilator_coverage merges the data and
# tb/coverage_report.py measures the line and branch points of rtl/env/*.v against COV_GOAL,
# with the exclusions of tb/env/coverage_exclusions.txt. Output: build/coverage/env/.

ENV_COV_DIR       := $(COV_DIR)/env
ENV_COV_RTL       := $(wildcard rtl/env/*.v)
ENV_COV_EXCL      := tb/env/coverage_exclusions.txt
ENV_COV_UNITS     := $(ENV_UNIT_TESTS)
ENV_COV_INPUTS    := $(ENV_COV_EXCL) $(COV_REPORT) $(ENV_LIST) $(ENV_FILELIST) $(ENV_COV_RTL) \
                     $(foreach u,$(ENV_COV_UNITS),tb/env/unit/$(u)/files.f)
ENV_COV_UNIT_DATS := $(foreach u,$(ENV_COV_UNITS),$(foreach s,$(UNIT_SEEDS),\
                       $(ENV_COV_DIR)/dat/unit-$(u)-s$(s).dat))
ENV_COV_TOP_DATS  := $(foreach t,$(ENV_VL_TESTS),$(ENV_COV_DIR)/dat/top-$(t).dat)
ENV_COV_UNIT_SIMS := $(foreach u,$(ENV_COV_UNITS),$(ENV_COV_DIR)/unit/$(u)/sim)

.PHONY: coverage-env coverage-env-inputs coverage-env-builds coverage-env-runs \
        coverage-env-report

coverage: coverage-env

coverage-env:
	@$(MAKE) --no-print-directory coverage-env-inputs
	@$(MAKE) --no-print-directory env-top-cases
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-env-builds
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-env-runs
	@$(MAKE) --no-print-directory coverage-env-report

coverage-env-inputs:
	@missing=0; for f in $(ENV_COV_INPUTS); do \
	  [ -f $$f ] || { echo "coverage-env: missing input $$f"; missing=1; }; done; \
	[ -n "$(ENV_VL_TESTS)" ] || { echo "coverage-env: no Verilator top tests in $(ENV_LIST)"; \
	  missing=1; }; \
	[ -n "$(ENV_COV_UNITS)" ] || { echo "coverage-env: no env unit tests"; missing=1; }; \
	for f in $(ENV_COV_RTL); do grep -qx "$$f" $(ENV_FILELIST) || \
	  { echo "coverage-env: $$f is not in $(ENV_FILELIST)"; missing=1; }; done; \
	exit $$missing

coverage-env-builds: $(ENV_COV_UNIT_SIMS) $(ENV_COV_DIR)/top/sim

coverage-env-runs: $(ENV_COV_UNIT_DATS) $(ENV_COV_TOP_DATS)

# Unit builds: the unit test's file list, the Makefile's test flags plus coverage.
$(foreach u,$(ENV_COV_UNITS),$(eval $(ENV_COV_DIR)/unit/$(u)/sim: \
  $(filter-out +%,$(shell cat tb/env/unit/$(u)/files.f 2>/dev/null))))
$(ENV_COV_DIR)/unit/%/sim: tb/env/unit/%/files.f $(wildcard rtl/env/include/*.vh) \
    $(wildcard tb/env/unit/*.svh) tb/env/coverage.mk
	@mkdir -p $(ENV_COV_DIR)/unit/$*
	@echo "== coverage build unit-$*"
	@$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) -j 2 -f tb/env/unit/$*/files.f --top-module tb_$* \
	    -Mdir $(ENV_COV_DIR)/unit/$*/obj -o ../sim > $(ENV_COV_DIR)/unit/$*/build.log 2>&1 \
	    || { tail -40 $(ENV_COV_DIR)/unit/$*/build.log; echo "coverage unit-$*: BUILD FAIL"; exit 1; }
	@touch $@

# Top build: as tb/env/env.mk (bound checkers on), plus coverage.
$(ENV_COV_DIR)/top/sim: $(ENV_RTL_SRC) $(ENV_FILELIST) $(ENV_TB_DEPS) $(ENV_SVA_FILES) \
    tb/env/coverage.mk
	@mkdir -p $(ENV_COV_DIR)/top
	@echo "== coverage build tb_env_top"
	@$(VERILATOR) $(ENV_VL_FLAGS) $(COV_FLAGS) -f $(ENV_FILELIST) +incdir+tb/env/top \
	    +define+ENV_TB_SVA $(ENV_SVA_FILES) $(ENV_TB_FILES) --top-module tb_env_top \
	    -Mdir $(ENV_COV_DIR)/top/obj -o ../sim > $(ENV_COV_DIR)/top/build.log 2>&1 \
	    || { tail -40 $(ENV_COV_DIR)/top/build.log; echo "coverage tb_env_top: BUILD FAIL"; exit 1; }
	@touch $@

# Unit runs: same plusargs and seeds as unit-<name>; pass needs exit 0 and "TEST PASSED".
# A test of tests/known_failures.txt that fails contributes no data and does not stop the target.
$(foreach u,$(ENV_COV_UNITS),$(foreach s,$(UNIT_SEEDS),\
  $(eval $(ENV_COV_DIR)/dat/unit-$(u)-s$(s).dat: $(ENV_COV_DIR)/unit/$(u)/sim)))
$(ENV_COV_DIR)/dat/unit-%.dat:
	@mkdir -p $(ENV_COV_DIR)/dat $(ENV_COV_DIR)/log
	@u=$$(echo $* | sed -e 's/-s[0-9]*$$//'); s=$$(echo $* | sed -e 's/^.*-s//'); \
	log=$(ENV_COV_DIR)/log/unit-$*.log; rm -f $@ $@.tmp; \
	$(ENV_COV_DIR)/unit/$$u/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s \
	    +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log || [ ! -s $@.tmp ]; then \
	  tail -20 $$log; echo "coverage unit-$$u seed $$s: FAIL (rc=$$rc)"; \
	  if $(call is_known,unit-$$u); then echo "unit-$$u: KNOWN FAIL, no data"; \
	    echo "# SystemC::Coverage-3" > $@; exit 0; fi; exit 1; fi; \
	mv $@.tmp $@; echo "coverage unit-$$u seed $$s: $$(grep 'TEST PASSED' $$log)"

# Top runs: the plusargs of tests.txt, then the scoreboard with the test's figures, as
# env-top-run/vl/<test> in tb/env/env.mk.
$(ENV_COV_TOP_DATS): $(ENV_COV_DIR)/top/sim $(ENV_LIST) | env-top-cases
$(ENV_COV_DIR)/dat/top-%.dat:
	@mkdir -p $(ENV_COV_DIR)/dat $(ENV_COV_DIR)/log
	@t=$*; $(env_parse); \
	log=$(ENV_COV_DIR)/log/top-$*.log; rec=$(ENV_COV_DIR)/log/top-$*.rec; \
	chk=$(ENV_COV_DIR)/log/top-$*.check; rm -f $@ $@.tmp $$rec $$chk; \
	$(ENV_COV_DIR)/top/sim $(VL_RUN_FLAGS) +verilator+seed+$$s \
	    +case=$(ENV_BUILD)/cases/$$c +record=$$rec $$args \
	    +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "SIM DONE" $$log && ! grep -q "%Error" $$log; then \
	  $(PYTHON) model/env/env_check.py $$rec --case $(ENV_BUILD)/cases/$$c --test $$t $$figs \
	      > $$chk 2>&1; rc=$$?; \
	else rc=1; tail -20 $$log; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$chk 2>/dev/null || [ ! -s $@.tmp ]; then \
	  tail -12 $$chk 2>/dev/null; echo "coverage top env $$t: FAIL"; \
	  if $(call is_known,env-top-$$t); then echo "env-top-$$t: KNOWN FAIL, no data"; \
	    echo "# SystemC::Coverage-3" > $@; exit 0; fi; exit 1; fi; \
	mv $@.tmp $@; echo "coverage top env $$t: $$(grep 'TEST PASSED' $$chk)"

# Merge, annotate, then measure rtl/env/*.v and check.
coverage-env-report: coverage-env-inputs
	@for f in $(ENV_COV_UNIT_DATS) $(ENV_COV_TOP_DATS); do \
	  [ -f $$f ] || { echo "coverage-env: missing data $$f"; exit 1; }; done
	@$(COV_VERILATOR_COVERAGE) --write $(ENV_COV_DIR)/merged.dat $(ENV_COV_UNIT_DATS) \
	    $(ENV_COV_TOP_DATS) > $(ENV_COV_DIR)/merge.log 2>&1 \
	    || { cat $(ENV_COV_DIR)/merge.log; exit 1; }
	@rm -rf $(ENV_COV_DIR)/annotate
	@$(COV_VERILATOR_COVERAGE) --annotate $(ENV_COV_DIR)/annotate --annotate-points \
	    $(ENV_COV_DIR)/merged.dat > $(ENV_COV_DIR)/annotate.log 2>&1 \
	    || { cat $(ENV_COV_DIR)/annotate.log; exit 1; }
	@$(PYTHON) $(COV_REPORT) --dat $(ENV_COV_DIR)/merged.dat --exclusions $(ENV_COV_EXCL) \
	    --goal $(COV_GOAL) --uncovered $(ENV_COV_DIR)/uncovered.txt --rtl $(ENV_COV_RTL) \
	    | tee $(ENV_COV_DIR)/report.txt; exit $${PIPESTATUS[0]}
	@echo "coverage-env: PASS (report $(ENV_COV_DIR)/report.txt)"
