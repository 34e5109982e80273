# Coverage of the lockstep comparator, included by the Makefile (make coverage runs it). The lsc
# unit tests (seeds of UNIT_SEEDS), the lsc_top tests of the d2, f2 and wide configurations of
# tb/lsc/top/tests.txt and a short campaign batch on lsc_usp_pair run in builds with line and
# user coverage; a run counts only when it passes. verilator_coverage merges the data and
# tb/coverage_report.py measures the line and branch points of rtl/lsc/*.v against COV_GOAL with
# the exclusions of tb/lsc/coverage_exclusions.txt, and the cover points of the lockstep
# comparator test plan (module lsc_top_cover). Output: build/coverage/lsc/.

LSC_COV_DIR      := $(COV_DIR)/lsc
LSC_COV_RTL      := $(wildcard rtl/lsc/*.v)
LSC_COV_EXCL     := tb/lsc/coverage_exclusions.txt
LSC_COV_PLAN     := doc/lsc_testplan.rst
LSC_COV_CFGS     := d2 f2 wide
LSC_COV_TOPS     := $(shell sed -e 's/\#.*//' $(LSC_TOP_LIST) 2>/dev/null | \
                      awk '$$2 == "d2" || $$2 == "f2" || $$2 == "wide" {print $$1}')
LSC_COV_CAMP     := +seed=3 +first=0 +flips=24
LSC_COV_INPUTS   := $(LSC_COV_EXCL) $(LSC_COV_PLAN) $(COV_REPORT) $(LSC_TOP_LIST) $(LSC_FILELIST) \
                    $(LSC_PAIR_FILELIST) $(LSC_COV_RTL) \
                    $(foreach u,$(LSC_UNIT_TESTS),tb/lsc/unit/$(u)/files.f)
LSC_COV_UNIT_DATS := $(foreach u,$(LSC_UNIT_TESTS),$(foreach s,$(UNIT_SEEDS),\
                       $(LSC_COV_DIR)/dat/unit-$(u)-s$(s).dat))
LSC_COV_TOP_DATS  := $(foreach t,$(LSC_COV_TOPS),$(LSC_COV_DIR)/dat/top-$(t).dat)
LSC_COV_CAMP_DAT  := $(LSC_COV_DIR)/dat/campaign.dat
LSC_COV_DATS      := $(LSC_COV_UNIT_DATS) $(LSC_COV_TOP_DATS) $(LSC_COV_CAMP_DAT)

.PHONY: coverage-lsc coverage-lsc-inputs coverage-lsc-builds coverage-lsc-runs coverage-lsc-report

coverage: coverage-lsc

coverage-lsc:
	@$(MAKE) --no-print-directory coverage-lsc-inputs
	@$(MAKE) --no-print-directory lsc-pair-cases
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-lsc-builds
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-lsc-runs
	@$(MAKE) --no-print-directory coverage-lsc-report

coverage-lsc-inputs:
	@missing=0; for f in $(LSC_COV_INPUTS); do \
	  [ -f $$f ] || { echo "coverage-lsc: missing input $$f"; missing=1; }; done; \
	[ -n "$(LSC_COV_TOPS)" ] || { echo "coverage-lsc: no d2, f2 or wide tests in $(LSC_TOP_LIST)"; \
	  missing=1; }; \
	for f in $(LSC_COV_RTL); do grep -qx "$$f" $(LSC_PAIR_FILELIST) || \
	  { echo "coverage-lsc: $$f is not in $(LSC_PAIR_FILELIST)"; missing=1; }; done; \
	exit $$missing

coverage-lsc-builds: $(foreach u,$(LSC_UNIT_TESTS),$(LSC_COV_DIR)/unit/$(u)/sim) \
    $(foreach c,$(LSC_COV_CFGS),$(LSC_COV_DIR)/top/$(c)/sim) $(LSC_COV_DIR)/campaign/sim

coverage-lsc-runs: $(LSC_COV_DATS)

# Unit builds: the unit test's file list, the Makefile's test flags plus coverage.
$(foreach u,$(LSC_UNIT_TESTS),$(eval $(LSC_COV_DIR)/unit/$(u)/sim: \
  $(filter-out +%,$(shell cat tb/lsc/unit/$(u)/files.f 2>/dev/null))))
$(LSC_COV_DIR)/unit/%/sim: tb/lsc/unit/%/files.f $(wildcard rtl/lsc/include/*.vh) \
    $(wildcard tb/lsc/unit/*.svh) tb/lsc/coverage.mk
	@mkdir -p $(LSC_COV_DIR)/unit/$*
	@echo "== coverage build unit-$*"
	@$(VERILATOR) $(VL_TB_FLAGS) $(COV_FLAGS) -j 2 -f tb/lsc/unit/$*/files.f --top-module tb_$* \
	    -Mdir $(LSC_COV_DIR)/unit/$*/obj -o ../sim > $(LSC_COV_DIR)/unit/$*/build.log 2>&1 \
	    || { tail -40 $(LSC_COV_DIR)/unit/$*/build.log; echo "coverage unit-$*: BUILD FAIL"; exit 1; }
	@touch $@

# Top builds: as tb/lsc/lsc.mk (checkers and cover points bound), plus coverage.
$(LSC_COV_DIR)/top/%/sim: $(LSC_RTL_SRC) $(LSC_FILELIST) $(LSC_TOP_DEPS) $(LSC_TOP_SVA) \
    tb/lsc/coverage.mk
	@mkdir -p $(LSC_COV_DIR)/top/$*
	@echo "== coverage build tb_lsc_top ($*)"
	@$(VERILATOR) $(LSC_VL_FLAGS) $(COV_FLAGS) -f $(LSC_FILELIST) +incdir+tb/lsc/top \
	    $(call lsc_cfg_flags,$*) +define+LSC_TB_SVA $(LSC_TOP_SVA) $(LSC_TOP_FILES) \
	    --top-module tb_lsc_top -Mdir $(LSC_COV_DIR)/top/$*/obj -o ../sim \
	    > $(LSC_COV_DIR)/top/$*/build.log 2>&1 \
	    || { tail -40 $(LSC_COV_DIR)/top/$*/build.log; echo "coverage tb_lsc_top ($*): BUILD FAIL"; exit 1; }
	@touch $@

# The campaign on the pair, for lsc_usp_pair.v: its cover points are bound into lsc_top too.
$(LSC_COV_DIR)/campaign/sim: $(LSC_PAIR_SRC) $(LSC_CAMP_DEPS) $(LSC_TOP_SVA) tb/lsc/coverage.mk
	@mkdir -p $(LSC_COV_DIR)/campaign
	@echo "== coverage build tb_lsc_campaign"
	@$(VERILATOR) $(LSC_VL_FLAGS) $(COV_FLAGS) -Wno-MULTIDRIVEN -f $(LSC_PAIR_FILELIST) \
	    +incdir+tb/lsc/pair $(LSC_TOP_SVA) $(LSC_CAMP_TB) --top-module tb_lsc_campaign \
	    -Mdir $(LSC_COV_DIR)/campaign/obj -o ../sim > $(LSC_COV_DIR)/campaign/build.log 2>&1 \
	    || { tail -40 $(LSC_COV_DIR)/campaign/build.log; echo "coverage tb_lsc_campaign: BUILD FAIL"; exit 1; }
	@touch $@

# Unit runs: the seeds of UNIT_SEEDS; pass needs exit 0 and "TEST PASSED". A known failure
# contributes no data and does not stop the target.
$(foreach u,$(LSC_UNIT_TESTS),$(foreach s,$(UNIT_SEEDS),\
  $(eval $(LSC_COV_DIR)/dat/unit-$(u)-s$(s).dat: $(LSC_COV_DIR)/unit/$(u)/sim)))
$(LSC_COV_DIR)/dat/unit-%.dat:
	@mkdir -p $(LSC_COV_DIR)/dat $(LSC_COV_DIR)/log
	@u=$$(echo $* | sed -e 's/-s[0-9]*$$//'); s=$$(echo $* | sed -e 's/^.*-s//'); \
	log=$(LSC_COV_DIR)/log/unit-$*.log; rm -f $@ $@.tmp; \
	$(LSC_COV_DIR)/unit/$$u/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s \
	    +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log || [ ! -s $@.tmp ]; then \
	  tail -20 $$log; echo "coverage unit-$$u seed $$s: FAIL (rc=$$rc)"; \
	  if $(call is_known,unit-$$u); then echo "unit-$$u: KNOWN FAIL, no data"; \
	    echo "# SystemC::Coverage-3" > $@; exit 0; fi; exit 1; fi; \
	mv $@.tmp $@; echo "coverage unit-$$u seed $$s: $$(grep 'TEST PASSED' $$log)"

# Top runs: the plusargs of tests.txt.
$(foreach t,$(LSC_COV_TOPS),$(eval $(LSC_COV_DIR)/dat/top-$(t).dat: $(LSC_COV_DIR)/top/$(shell \
  sed -e 's/\#.*//' $(LSC_TOP_LIST) | awk -v t=$(t) '$$1==t {print $$2}')/sim $(LSC_TOP_LIST)))
$(LSC_COV_DIR)/dat/top-%.dat:
	@mkdir -p $(LSC_COV_DIR)/dat $(LSC_COV_DIR)/log
	@t=$*; line=$$(sed -e 's/\#.*//' $(LSC_TOP_LIST) | awk -v t=$$t '$$1==t'); \
	cfg=$$(echo "$$line" | awk '{print $$2}'); \
	args=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) printf "%s ", $$i}'); \
	s=$$(echo "$$args" | tr ' ' '\n' | sed -n 's/^+seed=//p'); s=$${s:-1}; \
	log=$(LSC_COV_DIR)/log/top-$*.log; rm -f $@ $@.tmp; \
	$(LSC_COV_DIR)/top/$$cfg/sim $(VL_RUN_FLAGS) +verilator+seed+$$s $$args \
	    +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log || [ ! -s $@.tmp ]; then \
	  tail -20 $$log; echo "coverage top lsc $$t: FAIL (rc=$$rc)"; \
	  if $(call is_known,lsc-top-$$t); then echo "lsc-top-$$t: KNOWN FAIL, no data"; \
	    echo "# SystemC::Coverage-3" > $@; exit 0; fi; exit 1; fi; \
	mv $@.tmp $@; echo "coverage top lsc $$t: $$(grep 'TEST PASSED' $$log)"

$(LSC_COV_CAMP_DAT): $(LSC_COV_DIR)/campaign/sim | lsc-pair-cases
	@mkdir -p $(LSC_COV_DIR)/dat $(LSC_COV_DIR)/log
	@log=$(LSC_COV_DIR)/log/campaign.log; rm -f $@ $@.tmp; \
	$(LSC_COV_DIR)/campaign/sim $(VL_RUN_FLAGS) +verilator+seed+1 +case=$(BUILD)/cases/dct_main \
	    $(LSC_COV_CAMP) +verilator+coverage+file+$@.tmp > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log || [ ! -s $@.tmp ]; then \
	  tail -20 $$log; echo "coverage campaign lsc: FAIL (rc=$$rc)"; exit 1; fi; \
	mv $@.tmp $@; echo "coverage campaign lsc: $$(grep '^CAMPAIGN flips' $$log)"

# Merge, annotate, then measure rtl/lsc/*.v, the exclusions and the cover points.
coverage-lsc-report: coverage-lsc-inputs
	@for f in $(LSC_COV_DATS); do \
	  [ -f $$f ] || { echo "coverage-lsc: missing data $$f"; exit 1; }; done
	@$(COV_VERILATOR_COVERAGE) --write $(LSC_COV_DIR)/merged.dat $(LSC_COV_DATS) \
	    > $(LSC_COV_DIR)/merge.log 2>&1 || { cat $(LSC_COV_DIR)/merge.log; exit 1; }
	@rm -rf $(LSC_COV_DIR)/annotate
	@$(COV_VERILATOR_COVERAGE) --annotate $(LSC_COV_DIR)/annotate --annotate-points \
	    $(LSC_COV_DIR)/merged.dat > $(LSC_COV_DIR)/annotate.log 2>&1 \
	    || { cat $(LSC_COV_DIR)/annotate.log; exit 1; }
	@$(PYTHON) $(COV_REPORT) --dat $(LSC_COV_DIR)/merged.dat --exclusions $(LSC_COV_EXCL) \
	    --goal $(COV_GOAL) --uncovered $(LSC_COV_DIR)/uncovered.txt --rtl $(LSC_COV_RTL) \
	    --testplan $(LSC_COV_PLAN) --cover-module lsc_top_cover \
	    | tee $(LSC_COV_DIR)/report.txt; exit $${PIPESTATUS[0]}
	@echo "coverage-lsc: PASS (report $(LSC_COV_DIR)/report.txt)"
