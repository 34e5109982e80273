# Top-level tests of usp_top (included by the Makefile). One Verilator build per link mask, every
# test of tb/top/tests.txt run on both as plusarg variants, the main DCT test and a few directed
# ones also under Icarus, and the trimmed and full dumps (spectra and intervals) compared byte for
# byte. The Icarus run of the main DCT test is compared with the Verilator one as well.

TOP_BUILD    := $(BUILD)/top
TOP_LIST     := tb/top/tests.txt
TOP_CASES    := $(shell sed -e 's/\#.*//' $(TOP_LIST) 2>/dev/null | awk 'NF{print $$2}' | sort -u)
TOP_TB_FILES := tb/top/usp_axi_mem.sv tb/top/usp_sensor.sv tb/top/usp_tick_gen.sv \
                tb/top/usp_scoreboard.sv tb/top/usp_interval_mon.sv tb/top/tb_top.sv
TOP_SVA_CHECKERS := tb/checkers/usp_axi_chk.sv tb/checkers/usp_rot_chk.sv
TOP_SVA_DEPS := tb/top/tb_top_sva.sv tb/top/tb_latency_sva.sv tb/top/tb_top_cover.sv \
                $(TOP_SVA_CHECKERS)
TOP_RTL_INC  := $(wildcard rtl/include/*.vh rtl/include/*/*.vh)
TOP_ICARUS_TESTS := dct_main dct_budget dct_reset bad_reg drain_queue dct_arm_tick
TOP_ICARUS_CMP := dct_main
TOP_RUNS     := $(foreach m,$(MASKS),$(foreach t,$(TOP_TESTS),top-run/$(m)/$(t)))
TOP_IVL_RUNS := $(addprefix top-ivl/,$(TOP_ICARUS_TESTS))
TOP_CASE_DIRS := $(addprefix $(BUILD)/cases/,$(TOP_CASES))
MODEL_SRC    := $(wildcard model/*.py) $(wildcard tests/cases/*)

# fields of a test line: $(call top_field,TEST,awk-expression)
top_line = sed -e 's/\#.*//' $(TOP_LIST) | awk -v t=$(1) '$$1==t'
# shell fragment: from test name $$t set c (case), args (plusargs) and s (seed, default 1)
top_parse = line=$$($(call top_line,$$t)); c=$$(echo "$$line" | awk '{print $$2}'); \
	args=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) printf "%s ", $$i}'); \
	s=$$(echo "$$args" | tr ' ' '\n' | sed -n 's/^+seed=//p'); s=$${s:-1}

.PHONY: top-tests top-build top-cases top-runs top-icarus top-cmp $(TOP_RUNS) $(TOP_IVL_RUNS)

top-tests:
	@$(MAKE) --no-print-directory top-build top-cases
	@$(MAKE) --no-print-directory -j$(JOBS) top-runs top-icarus
	@$(MAKE) --no-print-directory top-cmp
	@$(MAKE) --no-print-directory rand-tests
	@echo "top-tests: PASS"

top-build: $(TOP_BUILD)/trimmed/sim $(TOP_BUILD)/full/sim $(TOP_BUILD)/icarus/sim.vvp

top-cases: $(addsuffix /case.txt,$(TOP_CASE_DIRS))

$(BUILD)/cases/%/case.txt: $(MODEL_SRC)
	@mkdir -p $(dir $@)
	$(PYTHON) model/usp_cases.py $* $(BUILD)/cases/$*

# Verilator: assertions on (bound AXI checker and engine invariants), random initial state.
# Verilator skips a build whose inputs did not change without touching the binary, hence the
# touch (the include files are prerequisites of both builds).
$(TOP_BUILD)/%/sim: $(RTL_SRC) $(TOP_RTL_INC) rtl/usp_%.f $(TOP_TB_FILES) $(TOP_SVA_DEPS) \
    tb/top/top.mk
	@mkdir -p $(TOP_BUILD)/$*
	@echo "== verilator tb_top ($*)"
	@$(VERILATOR) $(VL_TB_FLAGS) --timescale 1ns/1ps -f rtl/usp_$*.f +incdir+tb/top \
	    +define+USP_TB_SVA $(if $(filter full,$*),+define+USP_TB_FULL) \
	    $(TOP_SVA_CHECKERS) $(TOP_TB_FILES) --top-module tb_top \
	    -Mdir $(TOP_BUILD)/$*/obj -o ../sim > $(TOP_BUILD)/$*/build.log 2>&1 \
	    || { tail -40 $(TOP_BUILD)/$*/build.log; echo "tb_top ($*): BUILD FAIL"; exit 1; }
	@touch $@

# Icarus 13: trimmed mask, plain modules only (no bound checkers).
$(TOP_BUILD)/icarus/sim.vvp: $(RTL_SRC) $(TOP_RTL_INC) rtl/usp_trimmed.f $(TOP_TB_FILES) tb/top/top.mk
	@mkdir -p $(TOP_BUILD)/icarus
	@echo "== iverilog tb_top (trimmed)"
	@grep -v '^//' rtl/usp_trimmed.f > $(TOP_BUILD)/icarus/files.f
	@$(IVERILOG) -g2012 -o $@ -c $(TOP_BUILD)/icarus/files.f -I tb/top -s tb_top \
	    $(TOP_TB_FILES) > $(TOP_BUILD)/icarus/build.log 2>&1 \
	    || { tail -40 $(TOP_BUILD)/icarus/build.log; echo "tb_top (icarus): BUILD FAIL"; exit 1; }

top-runs: $(TOP_RUNS)

$(filter top-run/trimmed/%,$(TOP_RUNS)): $(TOP_BUILD)/trimmed/sim
$(filter top-run/full/%,$(TOP_RUNS)): $(TOP_BUILD)/full/sim
$(TOP_IVL_RUNS): $(TOP_BUILD)/icarus/sim.vvp
$(TOP_RUNS) $(TOP_IVL_RUNS): | top-cases

# top-run/<mask>/<test>: pass needs exit 0 and the "TEST PASSED" line. Verilator's $urandom
# follows +verilator+seed, so it gets the test's +seed too.
$(TOP_RUNS): top-run/%:
	@m=$(word 1,$(subst /, ,$*)); t=$(word 2,$(subst /, ,$*)); \
	$(top_parse); \
	log=$(TOP_BUILD)/$$m/$$t.log; dump=$(TOP_BUILD)/$$m/$$t.dump; rm -f $$dump; \
	$(TOP_BUILD)/$$m/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +test=$$t \
	    +case=$(BUILD)/cases/$$c +dump=$$dump $$args > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	  tail -30 $$log; echo "top $$m $$t: FAIL (rc=$$rc)"; exit 1; fi; \
	echo "top $$m $$t: $$(grep 'TEST PASSED' $$log) ($$(grep -o 'interval min [0-9]* max [0-9]*' $$log))"

top-icarus: $(TOP_IVL_RUNS)

$(TOP_IVL_RUNS): top-ivl/%:
	@t=$*; $(top_parse); \
	log=$(TOP_BUILD)/icarus/$$t.log; dump=$(TOP_BUILD)/icarus/$$t.dump; rm -f $$dump; \
	$(VVP) -n $(TOP_BUILD)/icarus/sim.vvp +test=$$t +case=$(BUILD)/cases/$$c +dump=$$dump \
	    $$args > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	  tail -30 $$log; echo "top icarus $$t: FAIL (rc=$$rc)"; exit 1; fi; \
	echo "top icarus $$t: $$(grep 'TEST PASSED' $$log)"

# Both masks give identical spectra and intervals; a case whose image loads under one mask only
# (its err_code differs between the masks) is not compared. Icarus matches Verilator too.
top-cmp:
	@for t in $(TOP_TESTS); do \
	  c=$$($(call top_line,$$t) | awk '{print $$2}'); ct=$(BUILD)/cases/$$c/case.txt; \
	  et=$$(awk '$$1=="err_code.trimmed"{print $$2}' $$ct); \
	  ef=$$(awk '$$1=="err_code.full"{print $$2}' $$ct); \
	  if [ "$$et" != "$$ef" ]; then echo "top cmp $$t: masks differ by design, not compared"; \
	    continue; fi; \
	  cmp $(TOP_BUILD)/trimmed/$$t.dump $(TOP_BUILD)/full/$$t.dump \
	    || { echo "top cmp $$t: trimmed and full dumps differ"; exit 1; }; \
	  echo "top cmp $$t: trimmed == full ($$(grep -c '^S' $(TOP_BUILD)/trimmed/$$t.dump) spectra)"; \
	done
	@for t in $(TOP_ICARUS_CMP); do \
	  cmp $(TOP_BUILD)/trimmed/$$t.dump $(TOP_BUILD)/icarus/$$t.dump \
	    || { echo "top cmp $$t: Verilator and Icarus dumps differ"; exit 1; }; \
	  echo "top cmp $$t: verilator == icarus"; \
	done
