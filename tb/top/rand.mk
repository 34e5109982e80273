# Constrained-random top-level tests (included by the Makefile after tb/top/top.mk and
# tb/coverage.mk). model/usp_randcases.py draws every case of tb/top/rand_tests.txt from its
# fixed seed into build/cases/<name>/; each runs on the Verilator builds of tb/top/top.mk with
# its own plusargs (run.args). A legal case passes when the bench passes, every tick was
# accepted, every spectrum was written and compared, and the interval of every frame equals
# the model's L; a bad image passes when the load stops with the predicted code and index.
# Trimmed-links cases run on both builds and their dumps are compared byte for byte.

RAND_LIST    := tb/top/rand_tests.txt
RAND_TESTS   := $(shell sed -e 's/\#.*//' $(RAND_LIST) 2>/dev/null | awk 'NF{print $$1}')
RAND_RUNS    := $(shell sed -e 's/\#.*//' $(RAND_LIST) 2>/dev/null | \
                  awk 'NF{for (i = 5; i <= NF; i++) print "top-rand/" $$i "/" $$1}')
RAND_BOTH    := $(shell sed -e 's/\#.*//' $(RAND_LIST) 2>/dev/null | \
                  awk 'NF >= 6 {print $$1}')
RAND_STAMP   := $(BUILD)/cases/rand.stamp
RAND_GEN_JOBS ?= 4
RAND_MASK_FILE := rtl/include/trimmed/usp_link_mask.vh

.PHONY: rand-tests rand-cases rand-runs rand-cmp $(RAND_RUNS)

rand-tests:
	@$(MAKE) --no-print-directory $(TOP_BUILD)/trimmed/sim $(TOP_BUILD)/full/sim rand-cases
	@rm -f $(TOP_BUILD)/*/*.rand
	@$(MAKE) --no-print-directory -j$(JOBS) rand-runs
	@$(MAKE) --no-print-directory rand-cmp
	@n=$(words $(RAND_RUNS)); p=$$(cat $(TOP_BUILD)/*/*.rand | grep -c '^pass$$'); \
	k=$$(cat $(TOP_BUILD)/*/*.rand | grep -c '^known$$'); \
	[ $$((p + k)) -eq $$n ] || { echo "rand-tests: $$((p + k)) of $$n runs reported"; exit 1; }; \
	echo "rand-tests: PASS ($(words $(RAND_TESTS)) cases, $$n runs: $$p passed," \
	     "$$k known failures)"

rand-cases: $(RAND_STAMP)

$(RAND_STAMP): $(MODEL_SRC) $(RAND_LIST) $(RAND_MASK_FILE) tb/top/rand.mk
	@mkdir -p $(dir $@)
	@echo "== random cases ($(words $(RAND_TESTS)) from $(RAND_LIST))"
	@$(PYTHON) model/usp_randcases.py $(RAND_LIST) $(BUILD)/cases -j $(RAND_GEN_JOBS)
	@touch $@

rand-runs: $(RAND_RUNS)

$(filter top-rand/trimmed/%,$(RAND_RUNS)): $(TOP_BUILD)/trimmed/sim
$(filter top-rand/full/%,$(RAND_RUNS)): $(TOP_BUILD)/full/sim
$(RAND_RUNS): | rand-cases

rand_known = { $(call is_known,top-rand/$(1)/$(2)) || $(call is_known,top-rand/$(2)); }

# shell fragment: from $$c (case folder) and $$m (build) set args, s (seed), L, ticks, ec
rand_parse = args=$$(cat $$c/run.args); \
	s=$$(echo "$$args" | tr ' ' '\n' | sed -n 's/^+seed=//p'); \
	L=$$(awk '$$1=="L"{print $$2}' $$c/case.txt); \
	ticks=$$(awk '$$1=="ticks"{print $$2}' $$c/case.txt); \
	ec=$$(awk -v k=err_code.$$m '$$1==k{print $$2}' $$c/case.txt)

# Checks on the log of a passing bench run: a legal case accepted every tick, wrote and
# compared every spectrum and kept the interval at L in every frame.
rand_judge = if [ $$rc -eq 0 ] && grep -q "TEST PASSED" $$log; then \
	  if [ "$$ec" = 0 ]; then \
	    grep -q "ticks $$ticks accepted, 0 dropped" $$log \
	      || { why="not all $$ticks ticks accepted"; rc=98; }; \
	    grep -q "$$ticks good, 0 bad.*, $$ticks spectra" $$log \
	      || { why="results or spectra not $$ticks"; rc=98; }; \
	    grep -q "interval min $$L max $$L (L $$L)" $$log \
	      || { why="interval not L = $$L"; rc=98; }; \
	  fi; \
	else why="bench failed"; [ $$rc -ne 0 ] || rc=99; fi

# top-rand/<build>/<name>: one run; a run listed in tests/known_failures.txt as
# top-rand/<build>/<name>, or a case listed as top-rand/<name> (every build), reports KNOWN FAIL
# and does not stop the target.
$(RAND_RUNS): top-rand/%:
	@m=$(word 1,$(subst /, ,$*)); t=$(word 2,$(subst /, ,$*)); c=$(BUILD)/cases/$$t; \
	$(rand_parse); \
	log=$(TOP_BUILD)/$$m/$$t.log; dump=$(TOP_BUILD)/$$m/$$t.dump; res=$(TOP_BUILD)/$$m/$$t.rand; \
	rm -f $$dump $$res; \
	$(TOP_BUILD)/$$m/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +test=$$t +case=$$c \
	    +dump=$$dump $$args > $$log 2>&1; rc=$$?; \
	$(rand_judge); \
	if [ $$rc -ne 0 ]; then \
	  if $(call rand_known,$$m,$$t); then \
	    echo "top $$m $$t: KNOWN FAIL ($$why, rc=$$rc, log $$log)"; \
	    echo known > $$res; exit 0; fi; \
	  tail -30 $$log; echo "top $$m $$t: FAIL ($$why, rc=$$rc)"; exit 1; fi; \
	if [ "$$ec" = 0 ]; then what="L $$L, $$ticks frames"; \
	else what="load error $$ec as predicted"; fi; \
	echo pass > $$res; \
	echo "top $$m $$t: $$(grep 'TEST PASSED' $$log) ($$what," \
	     "$$(grep -o 'interval min [0-9]* max [0-9]*' $$log))"

# Cases that run on both builds and load on both: identical spectra and intervals.
rand-cmp:
	@for t in $(RAND_BOTH); do \
	  ct=$(BUILD)/cases/$$t/case.txt; \
	  et=$$(awk '$$1=="err_code.trimmed"{print $$2}' $$ct); \
	  ef=$$(awk '$$1=="err_code.full"{print $$2}' $$ct); \
	  if [ "$$et" != "$$ef" ]; then echo "top cmp $$t: masks differ by design, not compared"; \
	    continue; fi; \
	  if [ ! -f $(TOP_BUILD)/trimmed/$$t.dump ] || [ ! -f $(TOP_BUILD)/full/$$t.dump ]; then \
	    if $(call rand_known,trimmed,$$t) || $(call rand_known,full,$$t); then \
	      echo "top cmp $$t: KNOWN FAIL (no dump)"; continue; fi; \
	    echo "top cmp $$t: dump missing"; exit 1; fi; \
	  cmp -s $(TOP_BUILD)/trimmed/$$t.dump $(TOP_BUILD)/full/$$t.dump \
	    || { if $(call rand_known,trimmed,$$t) || $(call rand_known,full,$$t); then \
	           echo "top cmp $$t: KNOWN FAIL (dumps differ)"; continue; fi; \
	         echo "top cmp $$t: trimmed and full dumps differ"; exit 1; }; \
	done; echo "top cmp random: trimmed == full on every case that loads on both"

# ------------------------------------------------------------------ coverage
# The random runs feed make coverage too (tb/coverage.mk: same builds, same plusargs).
RAND_COV_DATS := $(foreach r,$(RAND_RUNS),\
                   $(COV_DIR)/dat/rand-$(word 2,$(subst /, ,$(r)))-$(word 3,$(subst /, ,$(r))).dat)
COV_TOP_DATS  += $(RAND_COV_DATS)
coverage-runs: $(RAND_COV_DATS)
$(foreach m,$(MASKS),$(eval $(filter $(COV_DIR)/dat/rand-$(m)-%,$(RAND_COV_DATS)): \
  $(COV_DIR)/top/$(m)/sim))

$(RAND_COV_DATS): $(COV_DIR)/dat/rand-%.dat: | rand-cases
	@mkdir -p $(COV_DIR)/dat $(COV_DIR)/log
	@m=$(word 1,$(subst -, ,$*)); t=$$(echo $* | sed -e 's/^[a-z]*-//'); \
	c=$(BUILD)/cases/$$t; \
	$(rand_parse); \
	log=$(COV_DIR)/log/rand-$*.log; rm -f $@ $@.tmp; \
	$(COV_DIR)/top/$$m/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +test=$$t +case=$$c \
	    +dump=$(COV_DIR)/log/rand-$*.dump $$args +verilator+coverage+file+$@.tmp \
	    > $$log 2>&1; rc=$$?; \
	$(rand_judge); \
	if [ $$rc -ne 0 ] || [ ! -s $@.tmp ]; then \
	  if $(call rand_known,$$m,$$t); then \
	    echo "coverage top $$m $$t: KNOWN FAIL, no data"; echo "# SystemC::Coverage-3" > $@; \
	    exit 0; fi; \
	  tail -20 $$log; echo "coverage top $$m $$t: FAIL ($$why, rc=$$rc)"; exit 1; fi; \
	mv $@.tmp $@; echo "coverage top $$m $$t: $$(grep 'TEST PASSED' $$log)"
