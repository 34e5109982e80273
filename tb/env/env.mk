# Tests of the envelope demodulator (included by the Makefile; make test runs env-tests): the
# model's pytest suite, the unit benches tb/env/unit/<unit>/ (tb_<unit>.sv, files.f, the
# Makefile's unit recipe and seeds) and the top-level tests of tb/env/top/tests.txt: one
# Verilator build with the bound checkers, one Icarus build of the plain bench; every run's
# record is judged by the scoreboard model/env/env_check.py against the test's figures.

ENV_BUILD      := $(BUILD)/env
ENV_JOBS       ?= 2
ENV_LIST       := tb/env/top/tests.txt
ENV_FILELIST   := rtl/env/env.f
ENV_RTL_SRC    := $(wildcard rtl/env/*.v rtl/env/include/*.vh)
ENV_TB_FILES   := tb/env/top/env_tb_src.sv tb/env/top/env_tb_sink.sv tb/env/top/env_tb_apb.sv \
                  tb/env/top/tb_env_top.sv
ENV_TB_DEPS    := $(ENV_TB_FILES) tb/env/env.mk
ENV_SVA_FILES  := $(wildcard tb/checkers/env_*_chk.sv) $(wildcard tb/env/top/tb_env_top_sva.sv)
ENV_VL_FLAGS   := --binary --timing --assert -j $(ENV_JOBS) --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
                  --timescale 1ns/1ps
ENV_MODEL_SRC  := $(wildcard model/env/*.py)
ENV_UNIT_TESTS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard tb/env/unit/env_*/files.f)))))
ENV_TESTS      := $(shell sed -e 's/\#.*//' $(ENV_LIST) 2>/dev/null | awk 'NF{print $$1}')
ENV_VL_TESTS   := $(shell sed -e 's/\#.*//' $(ENV_LIST) 2>/dev/null | awk 'NF && $$2 ~ /vl/ && $$2 !~ /^ivl$$/ {print $$1}')
ENV_IVL_TESTS  := $(shell sed -e 's/\#.*//' $(ENV_LIST) 2>/dev/null | awk 'NF && $$2 ~ /ivl/ {print $$1}')
ENV_RUNS       := $(addprefix env-top-run/vl/,$(ENV_VL_TESTS)) \
                  $(addprefix env-top-run/ivl/,$(ENV_IVL_TESTS))

# shell fragment: from test name $$t set c (case), args (plusargs), figs (scoreboard figures)
env_parse = line=$$(sed -e 's/\#.*//' $(ENV_LIST) | awk -v t=$$t '$$1==t'); \
	args=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) if ($$i ~ /^\+/) printf "%s ", $$i}'); \
	figs=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) if ($$i !~ /^\+/) printf "--expect %s ", $$i}'); \
	c=$$(echo "$$args" | tr ' ' '\n' | sed -n 's/^+case=//p'); c=$${c:-$$t}; \
	s=$$(echo "$$args" | tr ' ' '\n' | sed -n 's/^+seed=//p'); s=$${s:-1}

.PHONY: env-tests env-model-test env-unit-tests env-top-tests env-top-build env-top-cases \
        env-top-cmp $(ENV_RUNS) $(addprefix unit-,$(ENV_UNIT_TESTS))

test: env-tests
model-test: env-model-test
unit-tests: env-unit-tests

env-tests: env-model-test env-unit-tests env-top-tests
	@echo "env-tests: PASS"

env-model-test:
	$(PYTHON) -m pytest -q -s model/env/tests

env-unit-tests:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix unit-,$(ENV_UNIT_TESTS))

$(addprefix unit-,$(ENV_UNIT_TESTS)): unit-%:
	$(subst tb/unit/,tb/env/unit/,$(unit_recipe))

env-top-tests:
	@$(MAKE) --no-print-directory env-top-build env-top-cases
	@$(MAKE) --no-print-directory -j$(JOBS) $(ENV_RUNS)
	@$(MAKE) --no-print-directory env-top-cmp
	@echo "env-top-tests: PASS"

# A test run by both simulators delivers the same outputs per channel (channel, data, flags in
# order); the edges differ, as the two simulators draw the bench's random idle cycles apart.
ENV_BOTH := $(filter $(ENV_VL_TESTS),$(ENV_IVL_TESTS))
env_outs = awk '/^O/{print $$4, $$5, $$6}' $(1) | sort -s -k1,1
env-top-cmp:
	@for t in $(ENV_BOTH); do \
	  cmp -s <($(call env_outs,$(ENV_BUILD)/vl/$$t.rec)) <($(call env_outs,$(ENV_BUILD)/ivl/$$t.rec)) \
	    || { echo "top env cmp $$t: Verilator and Icarus outputs differ"; exit 1; }; \
	  echo "top env cmp $$t: verilator == icarus ($$(grep -c '^O' $(ENV_BUILD)/vl/$$t.rec) outputs)"; \
	done

env-top-build: $(ENV_BUILD)/vl/sim $(if $(ENV_IVL_TESTS),$(ENV_BUILD)/ivl/sim.vvp)

ENV_CASES := $(sort $(foreach t,$(ENV_TESTS),$(shell sed -e 's/\#.*//' $(ENV_LIST) | \
               awk -v t=$(t) '$$1==t {c=t; for (i = 3; i <= NF; i++) if ($$i ~ /^\+case=/) \
               {c=$$i; sub(/^\+case=/, "", c)} print c}')))
env-top-cases: $(addprefix $(ENV_BUILD)/cases/,$(addsuffix /prog.txt,$(ENV_CASES)))

$(ENV_BUILD)/cases/%/prog.txt: $(ENV_MODEL_SRC)
	@mkdir -p $(dir $@)
	@$(PYTHON) model/env/env_cases.py $* $(ENV_BUILD)/cases/$*

# Verilator: assertions on (bound checkers), random initial state.
$(ENV_BUILD)/vl/sim: $(ENV_RTL_SRC) $(ENV_FILELIST) $(ENV_TB_DEPS) $(ENV_SVA_FILES)
	@mkdir -p $(ENV_BUILD)/vl
	@echo "== verilator tb_env_top"
	@$(VERILATOR) $(ENV_VL_FLAGS) -f $(ENV_FILELIST) +incdir+tb/env/top +define+ENV_TB_SVA \
	    $(ENV_SVA_FILES) $(ENV_TB_FILES) --top-module tb_env_top -Mdir $(ENV_BUILD)/vl/obj \
	    -o ../sim > $(ENV_BUILD)/vl/build.log 2>&1 \
	    || { tail -40 $(ENV_BUILD)/vl/build.log; echo "tb_env_top (verilator): BUILD FAIL"; exit 1; }

# Icarus 13: the plain bench without the bound checkers.
$(ENV_BUILD)/ivl/sim.vvp: $(ENV_RTL_SRC) $(ENV_FILELIST) $(ENV_TB_DEPS)
	@mkdir -p $(ENV_BUILD)/ivl
	@echo "== iverilog tb_env_top"
	@grep -v '^//' $(ENV_FILELIST) > $(ENV_BUILD)/ivl/files.f
	@$(IVERILOG) -g2012 -o $@ -c $(ENV_BUILD)/ivl/files.f -I tb/env/top -I rtl/env/include \
	    -s tb_env_top $(ENV_TB_FILES) > $(ENV_BUILD)/ivl/build.log 2>&1 \
	    || { tail -40 $(ENV_BUILD)/ivl/build.log; echo "tb_env_top (icarus): BUILD FAIL"; exit 1; }

$(filter env-top-run/vl/%,$(ENV_RUNS)): $(ENV_BUILD)/vl/sim
$(filter env-top-run/ivl/%,$(ENV_RUNS)): $(ENV_BUILD)/ivl/sim.vvp
$(ENV_RUNS): | env-top-cases

# env-top-run/<sim>/<test>: the bench must end with "SIM DONE", then the scoreboard must print
# "TEST PASSED" with every figure of the test met. A test listed in tests/known_failures.txt as
# env-top-<test> still runs; its failure is reported as KNOWN FAIL.
$(ENV_RUNS): env-top-run/%:
	@sim=$(word 1,$(subst /, ,$*)); t=$(word 2,$(subst /, ,$*)); \
	$(env_parse); \
	dir=$(ENV_BUILD)/$$sim; log=$$dir/$$t.log; rec=$$dir/$$t.rec; chk=$$dir/$$t.check; \
	rm -f $$rec $$chk; \
	if [ $$sim = vl ]; then \
	  $$dir/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +case=$(ENV_BUILD)/cases/$$c \
	      +record=$$rec $$args > $$log 2>&1; rc=$$?; \
	else \
	  $(VVP) -n $$dir/sim.vvp +case=$(ENV_BUILD)/cases/$$c +record=$$rec $$args \
	      > $$log 2>&1; rc=$$?; \
	fi; \
	if [ $$rc -eq 0 ] && grep -q "SIM DONE" $$log && ! grep -q "%Error" $$log; then \
	  $(PYTHON) model/env/env_check.py $$rec --case $(ENV_BUILD)/cases/$$c --test $$t $$figs \
	      > $$chk 2>&1; rc=$$?; \
	else rc=1; tail -20 $$log; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$chk 2>/dev/null; then \
	  tail -12 $$chk 2>/dev/null; echo "top env $$sim $$t: FAIL"; \
	  if $(call is_known,env-top-$$t); then echo "top env $$sim $$t: KNOWN FAIL"; exit 0; fi; \
	  exit 1; fi; \
	grep -v "TEST PASSED" $$chk | sed -e "s/^/top env $$sim $$t: /"; \
	echo "top env $$sim $$t: $$(grep 'TEST PASSED' $$chk) ($$(grep -o 'checks=[0-9]*' $$log) in the bench)"
