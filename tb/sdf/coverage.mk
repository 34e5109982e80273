# Coverage of the sigma-delta front end, included by tb/coverage.mk (make coverage runs it
# before the engine's). The sdf unit tests (SDF_UNIT_TESTS, seeds of UNIT_SEEDS) and the
# Verilator top tests of tb/sdf/top/tests.txt run in builds with line and user coverage; a run
# counts only when it passes (bench and scoreboard). verilator_coverage merges the data and
# tb/coverage_report.py measures the line and branch points of rtl/sdf/*.v against COV_GOAL,
# with the exclusions of tb/sdf/coverage_exclusions.txt, and the functional cover points of
# doc/sdf_testplan.rst (cover properties of sdf_top_cover, each hit at least once in the top
# tests). Output: build/coverage/sdf/.

SDF_COV_DIR       := $(COV_DIR)/sdf
SDF_COV_RTL       := $(wildcard rtl/sdf/*.v)
SDF_COV_EXCL      := tb/sdf/coverage_exclusions.txt
SDF_COV_TESTPLAN  := doc/sdf_testplan.rst
SDF_COV_UNITS     := $(SDF_UNIT_TESTS)
SDF_COV_INPUTS    := $(SDF_COV_EXCL) $(SDF_COV_TESTPLAN) $(COV_REPORT) $(SDF_LIST) $(SDF_FILELIST) $(SDF_COV_RTL) \
                     $(foreach u,$(SDF_COV_UNITS),tb/sdf/unit/$(u)/files.f)
SDF_COV_UNIT_DATS := $(foreach u,$(SDF_COV_UNITS),$(foreach s,$(UNIT_SEEDS),\
                       $(SDF_COV_DIR)/dat/unit-$(u)-s$(s).dat))
SDF_COV_TOP_DATS  := $(foreach t,$(SDF_VL_TESTS),$(SDF_COV_DIR)/dat/top-$(t).dat)
SDF_COV_UNIT_SIMS := $(foreach u,$(SDF_COV_UNITS),$(SDF_COV_DIR)/unit/$(u)/sim)

.PHONY: coverage-sdf coverage-sdf-inputs coverage-sdf-builds coverage-sdf-runs \
        coverage-sdf-report

coverage: coverage-sdf

coverage-sdf:
	@$(MAKE) --no-print-directory coverage-sdf-inputs
	@$(MAKE) --no-print-directory sdf-top-cases
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-sdf-builds
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-sdf-runs
	@$(MAKE) --no-print-directory coverage-sdf-report

coverage-sdf-inputs:
	@missing=0; for f in $(SDF_COV_INPUTS); do \
	  [ -f $$f ] || { echo "coverage-sdf: missing input $$f"; missing=1; }; done; \
	[ -n "$(SDF_VL_TESTS)" ] || { echo "coverage-sdf: no Verilator top tests in $(SDF_LIST)"; \
	  missing=1; }; \
	[ -n "$(SDF_COV_UNITS)" ] || { echo "coverage-sdf: no sdf unit tests"; missing=1; }; \
	for f in $(SDF_COV_RTL); do grep -qx "$$f" $(SDF_FILELIST) || \
	  { echo "coverage-sdf: $$f is not in $(SDF_FILELIST)"; missing=1; }; done; \
	exit $$missing

coverage-sdf-builds: $(SDF_COV_UNIT_SIMS) $(SDF_COV_DIR)/top/sim

coverage-sdf-runs: $(SDF_COV_UNIT_DATS) $(SDF_COV_TOP_DATS)

# Unit builds: the unit test's file list, the Makefile's test flags plus coverage.
$(foreach u,$(SDF_COV_UNITS),$(eval $(SDF_COV_DIR)/unit/$(u)/sim: \
  $(filter-out +%,$(shell cat tb/sdf/unit/$(u)/files.f 2>/dev/null))))
$(SDF_COV_DIR)/unit/%/sim: tb/sdf/unit/%/files.f $(wildcard rtl/sdf/include/*.vh) \
    $(wildcard tb/sdf/unit/*.svh) tb/sdf/coverage.mk
	@mkdir -p $(SDF_COV_DIR)/unit/$*
	@echo "== coverage build unit-$*"
	@$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) -j 2 -f tb/sdf/unit/$*/files.f --top-module tb_$* \
	    -Mdir $(SDF_COV_DIR)/unit/$*/obj -o ../sim > $(SDF_COV_DIR)/unit/$*/build.log 2>&1 \
	    || { tail -40 $(SDF_COV_DIR)/unit/$*/build.log; echo "coverage unit-$*: BUILD FAIL"; exit 1; }
	@touch $@

# Top build: as tb/sdf/sdf.mk (bound checkers on), plus coverage.
$(SDF_COV_DIR)/top/sim: $(SDF_RTL_SRC) $(SDF_FILELIST) $(SDF_TB_DEPS) $(SDF_SVA_FILES) \
    tb/sdf/coverage.mk
	@mkdir -p $(SDF_COV_DIR)/top
	@echo "== coverage build tb_sdf_top"
	@$(VERILATOR) $(SDF_VL_FLAGS) $(COV_FLAGS) -f $(SDF_FILELIST) +incdir+tb/sdf/top \
	    +define+SDF_TB_SVA $(SDF_SVA_FILES) $(SDF_TB_FILES) --top-module tb_sdf_top \
	    -Mdir $(SDF_COV_DIR)/top/obj -o ../sim > $(SDF_COV_DIR)/top/build.log 2>&1 \
	    || { tail -40 $(SDF_COV_DIR)/top/build.log; echo "coverage tb_sdf_top: BUILD FAIL"; exit 1; }
	@touch $@

# Unit runs: same plusargs and seeds as unit-<name>; pass needs exit 0 and "TEST PASSED".
# A test of tests/known_failures.txt that fails contributes no data and does not stop the target.
$(foreach u,$(SDF_COV_UNITS),$(foreach s,$(UNIT_SEEDS),\
  $(eval $(SDF_COV_DIR)/dat/unit-$(u)-s$(s).dat: $(SDF_COV_DIR)/unit/$(u)/sim)))
$(SDF_COV_DIR)/dat/unit-%.dat:
	@mkdir -p $(SDF_COV_DIR)/dat $(SDF_COV_DIR)/log
	@u=$$(echo $* | sed -e 's/-s[0-9]*$$//'); s=$$(echo $* | sed -e 's/^.*-s//'); \
	log=$(SDF_COV_DIR)/log/unit-$*.log; rm -f $@ $@.tmp; \
	$(SDF_COV_DIR)/unit/$$u/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s \
	    +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log || [ ! -s $@.tmp ]; then \
	  tail -20 $$log; echo "coverage unit-$$u seed $$s: FAIL (rc=$$rc)"; \
	  if $(call is_known,unit-$$u); then echo "unit-$$u: KNOWN FAIL, no data"; \
	    echo "# SystemC::Coverage-3" > $@; exit 0; fi; exit 1; fi; \
	mv $@.tmp $@; echo "coverage unit-$$u seed $$s: $$(grep 'TEST PASSED' $$log)"

# Top runs: the plusargs of tests.txt, then the scoreboard with the test's figures, as
# sdf-top-run/vl/<test> in tb/sdf/sdf.mk.
$(SDF_COV_TOP_DATS): $(SDF_COV_DIR)/top/sim $(SDF_LIST) | sdf-top-cases
$(SDF_COV_DIR)/dat/top-%.dat:
	@mkdir -p $(SDF_COV_DIR)/dat $(SDF_COV_DIR)/log
	@t=$*; $(sdf_parse); \
	log=$(SDF_COV_DIR)/log/top-$*.log; rec=$(SDF_COV_DIR)/log/top-$*.rec; \
	chk=$(SDF_COV_DIR)/log/top-$*.check; rm -f $@ $@.tmp $$rec $$chk; \
	$(SDF_COV_DIR)/top/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +test=$$t \
	    +case=$(SDF_BUILD)/cases/$$c +record=$$rec $$args \
	    +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "SIM DONE" $$log && ! grep -q "%Error" $$log; then \
	  $(PYTHON) model/sdf/sdf_check.py $$rec --test $$t $$figs > $$chk 2>&1; rc=$$?; \
	else rc=1; tail -20 $$log; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$chk 2>/dev/null || [ ! -s $@.tmp ]; then \
	  tail -12 $$chk 2>/dev/null; echo "coverage top sdf $$t: FAIL"; \
	  if $(call is_known,sdf-top-$$t); then echo "sdf-top-$$t: KNOWN FAIL, no data"; \
	    echo "# SystemC::Coverage-3" > $@; exit 0; fi; exit 1; fi; \
	mv $@.tmp $@; echo "coverage top sdf $$t: $$(grep 'TEST PASSED' $$chk)"

# Merge, annotate, then measure rtl/sdf/*.v and check.
coverage-sdf-report: coverage-sdf-inputs
	@for f in $(SDF_COV_UNIT_DATS) $(SDF_COV_TOP_DATS); do \
	  [ -f $$f ] || { echo "coverage-sdf: missing data $$f"; exit 1; }; done
	@$(COV_VERILATOR_COVERAGE) --write $(SDF_COV_DIR)/merged.dat $(SDF_COV_UNIT_DATS) \
	    $(SDF_COV_TOP_DATS) > $(SDF_COV_DIR)/merge.log 2>&1 \
	    || { cat $(SDF_COV_DIR)/merge.log; exit 1; }
	@rm -rf $(SDF_COV_DIR)/annotate
	@$(COV_VERILATOR_COVERAGE) --annotate $(SDF_COV_DIR)/annotate --annotate-points \
	    $(SDF_COV_DIR)/merged.dat > $(SDF_COV_DIR)/annotate.log 2>&1 \
	    || { cat $(SDF_COV_DIR)/annotate.log; exit 1; }
	@$(PYTHON) $(COV_REPORT) --dat $(SDF_COV_DIR)/merged.dat --exclusions $(SDF_COV_EXCL) \
	    --goal $(COV_GOAL) --uncovered $(SDF_COV_DIR)/uncovered.txt --rtl $(SDF_COV_RTL) \
	    --testplan $(SDF_COV_TESTPLAN) --cover-module sdf_top_cover \
	    | tee $(SDF_COV_DIR)/report.txt; exit $${PIPESTATUS[0]}
	@echo "coverage-sdf: PASS (report $(SDF_COV_DIR)/report.txt)"
