# Tests of the lockstep comparator (included by the Makefile): unit benches tb/lsc/unit/<unit>/
# run by the Makefile's unit-test recipe; lsc_top alone in tb/lsc/top/ (one build per DELAY and
# a 32-group build, tests in tb/lsc/top/tests.txt); lsc_usp_pair through every engine top-level
# scenario of tb/top/tests.txt; the fault campaign on the pair. make lsc-tests runs them all.

LSC_BUILD       := $(BUILD)/lsc
LSC_FILELIST    := rtl/lsc/lsc.f
LSC_PAIR_FILELIST := rtl/lsc/lsc_usp_pair.f
LSC_RTL_SRC     := $(wildcard rtl/lsc/*.v rtl/lsc/include/*.vh)
LSC_UNIT_TESTS  := lsc_rst_sync lsc_delay lsc_tree_xor lsc_tree_eq lsc_cmp lsc_err lsc_selftest \
                   lsc_regs
LSC_COMMON      := tb/lsc/common/lsc_tb_apb.sv tb/lsc/common/lsc_ref_units.sv \
                   tb/lsc/common/lsc_ref_top.sv
LSC_TOP_LIST    := tb/lsc/top/tests.txt
LSC_TOP_TESTS   := $(shell sed -e 's/\#.*//' $(LSC_TOP_LIST) 2>/dev/null | awk 'NF{print $$1}')
LSC_TOP_CFGS    := $(shell sed -e 's/\#.*//' $(LSC_TOP_LIST) 2>/dev/null | awk 'NF{print $$2}' | sort -u)
LSC_TOP_FILES   := $(LSC_COMMON) tb/lsc/top/tb_lsc_top.sv
LSC_TOP_DEPS    := $(LSC_TOP_FILES) tb/lsc/top/tb_lsc_faults.svh
LSC_TOP_SVA     := tb/checkers/lsc_apb_chk.sv tb/checkers/lsc_err_chk.sv tb/lsc/top/tb_lsc_top_cover.sv \
                   tb/lsc/top/tb_lsc_top_sva.sv
LSC_VL_FLAGS    := $(VL_TB_FLAGS) --timescale 1ns/1ps
LSC_TOP_RUNS    := $(addprefix lsc-top-run/,$(LSC_TOP_TESTS))

.PHONY: lsc-tests lsc-unit-tests lsc-top-tests lsc-top-build $(LSC_TOP_RUNS) \
        $(addprefix unit-,$(LSC_UNIT_TESTS))

test: lsc-tests

lsc-tests:
	@$(MAKE) --no-print-directory -j$(JOBS) lsc-unit-tests lsc-top-build lsc-pair-build \
	    lsc-campaign-build lsc-pair-cases
	@$(MAKE) --no-print-directory -j$(JOBS) lsc-top-tests lsc-pair-tests
	@$(MAKE) --no-print-directory lsc-campaign
	@echo "lsc-tests: PASS"

lsc-unit-tests: $(addprefix unit-,$(LSC_UNIT_TESTS))

# unit-lsc_<unit>: the Makefile's unit-test recipe pointed at tb/lsc/unit/<unit>/.
$(addprefix unit-,$(LSC_UNIT_TESTS)): unit-%:
	$(subst tb/unit/,tb/lsc/unit/,$(unit_recipe))

# ------------------------------------------------------------------ lsc_top alone
# Configurations: d<N> is the pair's (W 181, G 7) with DELAY N; wide is W 302, G 32, DELAY 1.
# f<N>: the d<N> configuration with the comparator fault injection (LSC_TB_FAULTS), a build
# of its own as it is several times larger.
lsc_cfg_flags = $(if $(filter wide,$(1)),+define+LSC_TB_WIDE -GDELAY=1, \
                  -GDELAY=$(patsubst f%,%,$(patsubst d%,%,$(1)))) \
                $(if $(filter f%,$(1)),+define+LSC_TB_FAULTS)

lsc-top-build: $(foreach c,$(LSC_TOP_CFGS),$(LSC_BUILD)/top/$(c)/sim)

$(LSC_BUILD)/top/%/sim: $(LSC_RTL_SRC) $(LSC_FILELIST) $(LSC_TOP_DEPS) $(LSC_TOP_SVA) tb/lsc/lsc.mk
	@mkdir -p $(LSC_BUILD)/top/$*
	@echo "== verilator tb_lsc_top ($*)"
	@$(VERILATOR) $(LSC_VL_FLAGS) -f $(LSC_FILELIST) +incdir+tb/lsc/top $(call lsc_cfg_flags,$*) +define+LSC_TB_SVA \
	    $(LSC_TOP_SVA) $(LSC_TOP_FILES) --top-module tb_lsc_top \
	    -Mdir $(LSC_BUILD)/top/$*/obj -o ../sim > $(LSC_BUILD)/top/$*/build.log 2>&1 \
	    || { tail -40 $(LSC_BUILD)/top/$*/build.log; echo "tb_lsc_top ($*): BUILD FAIL"; exit 1; }
	@touch $@

lsc-top-tests: $(LSC_TOP_RUNS)

# lsc-top-run/<test>: fields of tests.txt: name, configuration, plusargs (+test, +seed). Pass
# needs exit 0 and "TEST PASSED"; a test of tests/known_failures.txt (lsc-top-<test>) that fails
# is reported as KNOWN FAIL.
# each run needs only its own configuration's build
$(foreach t,$(LSC_TOP_TESTS),$(eval lsc-top-run/$(t): $(LSC_BUILD)/top/$(shell sed -e 's/\#.*//' \
  $(LSC_TOP_LIST) | awk -v t=$(t) '$$1==t {print $$2}')/sim))
$(LSC_TOP_RUNS): lsc-top-run/%:
	@t=$*; line=$$(sed -e 's/\#.*//' $(LSC_TOP_LIST) | awk -v t=$$t '$$1==t'); \
	cfg=$$(echo "$$line" | awk '{print $$2}'); \
	args=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) printf "%s ", $$i}'); \
	s=$$(echo "$$args" | tr ' ' '\n' | sed -n 's/^+seed=//p'); s=$${s:-1}; \
	log=$(LSC_BUILD)/top/$$cfg/$$t.log; \
	$(LSC_BUILD)/top/$$cfg/sim $(VL_RUN_FLAGS) +verilator+seed+$$s $$args > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	  tail -20 $$log; echo "top lsc $$t: FAIL (rc=$$rc)"; \
	  if $(call is_known,lsc-top-$$t); then echo "top lsc $$t: KNOWN FAIL"; exit 0; fi; exit 1; fi; \
	echo "top lsc $$t: $$(grep 'TEST PASSED' $$log) ($$(grep -o '[0-9]* latency measurements' $$log))"

-include tb/lsc/pair/pair.mk
