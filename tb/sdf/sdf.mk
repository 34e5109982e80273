# Top-level tests of sdf_top (included by the Makefile): one Verilator build with the bound
# checkers, one Icarus build of the plain bench; every run's record is judged by the model's
# scoreboard (model/sdf/sdf_check.py) against the test's figures. List: tb/sdf/top/tests.txt.

SDF_BUILD      := $(BUILD)/sdf
SDF_JOBS       ?= 3
SDF_LIST       := tb/sdf/top/tests.txt
SDF_FILELIST   := rtl/sdf/sdf.f
SDF_RTL_SRC    := $(wildcard rtl/sdf/*.v rtl/sdf/include/*.vh)
SDF_TB_FILES   := tb/sdf/top/sdf_tb_src.sv tb/sdf/top/sdf_tb_cap.sv tb/sdf/top/sdf_tb_sink.sv \
                  tb/sdf/top/sdf_tb_apb.sv tb/sdf/top/tb_sdf_top.sv
SDF_TB_DEPS    := $(SDF_TB_FILES) tb/sdf/top/tb_sdf_scenarios.svh tb/sdf/sdf.mk
SDF_SVA_FILES  := tb/checkers/sdf_apb_chk.sv tb/checkers/sdf_stream_chk.sv \
                  tb/checkers/sdf_fifo_chk.sv tb/checkers/sdf_comb_chk.sv \
                  tb/sdf/top/tb_sdf_top_cover.sv tb/sdf/top/tb_sdf_top_sva.sv
SDF_VL_FLAGS   := --binary --timing --assert -j $(SDF_JOBS) --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
                  --timescale 1ns/1ps
SDF_CASE_SRC   := model/sdf/sdf_cases.py model/sdf/sdf_mod2.py model/sdf/sdf_defs.py
SDF_TESTS      := $(shell sed -e 's/\#.*//' $(SDF_LIST) 2>/dev/null | awk 'NF{print $$1}')
SDF_VL_TESTS   := $(shell sed -e 's/\#.*//' $(SDF_LIST) 2>/dev/null | awk 'NF && $$3 ~ /vl/ && $$3 !~ /^ivl$$/ {print $$1}')
SDF_IVL_TESTS  := $(shell sed -e 's/\#.*//' $(SDF_LIST) 2>/dev/null | awk 'NF && $$3 ~ /ivl/ {print $$1}')
SDF_CASES      := $(shell sed -e 's/\#.*//' $(SDF_LIST) 2>/dev/null | awk 'NF{print $$2}' | sort -u)
SDF_RUNS       := $(addprefix sdf-top-run/vl/,$(SDF_VL_TESTS)) \
                  $(addprefix sdf-top-run/ivl/,$(SDF_IVL_TESTS))

# shell fragment: from test name $$t set c (case), args (plusargs), figs (scoreboard figures)
sdf_parse = line=$$(sed -e 's/\#.*//' $(SDF_LIST) | awk -v t=$$t '$$1==t'); \
	c=$$(echo "$$line" | awk '{print $$2}'); \
	args=$$(echo "$$line" | awk '{for (i = 4; i <= NF; i++) if ($$i ~ /^\+/) printf "%s ", $$i}'); \
	figs=$$(echo "$$line" | awk '{for (i = 4; i <= NF; i++) if ($$i !~ /^\+/) printf "--expect %s ", $$i}'); \
	s=$$(echo "$$args" | tr ' ' '\n' | sed -n 's/^+seed=//p'); s=$${s:-1}

.PHONY: sdf-top-tests sdf-top-build sdf-top-cases sdf-top-cmp $(SDF_RUNS)

test: sdf-top-tests

sdf-top-tests:
	@$(MAKE) --no-print-directory sdf-top-build sdf-top-cases
	@$(MAKE) --no-print-directory -j$(SDF_JOBS) $(SDF_RUNS)
	@$(MAKE) --no-print-directory sdf-top-cmp
	@echo "sdf-top-tests: PASS"

# A test run by both simulators leaves the same record (lines of one edge in any order).
SDF_BOTH := $(filter $(SDF_VL_TESTS),$(SDF_IVL_TESTS))
sdf-top-cmp:
	@for t in $(SDF_BOTH); do \
	  cmp -s <(sort $(SDF_BUILD)/vl/$$t.rec) <(sort $(SDF_BUILD)/ivl/$$t.rec) \
	    || { echo "top sdf cmp $$t: Verilator and Icarus records differ"; exit 1; }; \
	  echo "top sdf cmp $$t: verilator == icarus ($$(grep -c '^P' $(SDF_BUILD)/vl/$$t.rec) samples)"; \
	done

sdf-top-build: $(SDF_BUILD)/vl/sim $(if $(SDF_IVL_TESTS),$(SDF_BUILD)/ivl/sim.vvp)

sdf-top-cases: $(addprefix $(SDF_BUILD)/cases/,$(addsuffix /case.txt,$(SDF_CASES)))

$(SDF_BUILD)/cases/%/case.txt: $(SDF_CASE_SRC) tests/cases/sdf_%.txt
	@mkdir -p $(dir $@)
	$(PYTHON) model/sdf/sdf_cases.py $* $(SDF_BUILD)/cases/$*

# Verilator: assertions on (bound checkers), random initial state.
$(SDF_BUILD)/vl/sim: $(SDF_RTL_SRC) $(SDF_FILELIST) $(SDF_TB_DEPS) $(SDF_SVA_FILES)
	@mkdir -p $(SDF_BUILD)/vl
	@echo "== verilator tb_sdf_top"
	@$(VERILATOR) $(SDF_VL_FLAGS) -f $(SDF_FILELIST) +incdir+tb/sdf/top +define+SDF_TB_SVA \
	    $(SDF_SVA_FILES) \
	    $(SDF_TB_FILES) --top-module tb_sdf_top -Mdir $(SDF_BUILD)/vl/obj -o ../sim \
	    > $(SDF_BUILD)/vl/build.log 2>&1 \
	    || { tail -40 $(SDF_BUILD)/vl/build.log; echo "tb_sdf_top (verilator): BUILD FAIL"; exit 1; }

# Icarus 13: the plain bench without the bound checkers.
$(SDF_BUILD)/ivl/sim.vvp: $(SDF_RTL_SRC) $(SDF_FILELIST) $(SDF_TB_DEPS)
	@mkdir -p $(SDF_BUILD)/ivl
	@echo "== iverilog tb_sdf_top"
	@grep -v '^//' $(SDF_FILELIST) > $(SDF_BUILD)/ivl/files.f
	@$(IVERILOG) -g2012 -o $@ -c $(SDF_BUILD)/ivl/files.f -I tb/sdf/top -I rtl/sdf/include \
	    -s tb_sdf_top $(SDF_TB_FILES) > $(SDF_BUILD)/ivl/build.log 2>&1 \
	    || { tail -40 $(SDF_BUILD)/ivl/build.log; echo "tb_sdf_top (icarus): BUILD FAIL"; exit 1; }

$(filter sdf-top-run/vl/%,$(SDF_RUNS)): $(SDF_BUILD)/vl/sim
$(filter sdf-top-run/ivl/%,$(SDF_RUNS)): $(SDF_BUILD)/ivl/sim.vvp
$(SDF_RUNS): | sdf-top-cases

# sdf-top-run/<sim>/<test>: the bench must end with "SIM DONE", then the scoreboard must print
# "TEST PASSED" with every figure of the test met. A test listed in tests/known_failures.txt as
# sdf-top-<test> still runs; its failure is reported as KNOWN FAIL.
$(SDF_RUNS): sdf-top-run/%:
	@sim=$(word 1,$(subst /, ,$*)); t=$(word 2,$(subst /, ,$*)); \
	$(sdf_parse); \
	dir=$(SDF_BUILD)/$$sim; log=$$dir/$$t.log; rec=$$dir/$$t.rec; chk=$$dir/$$t.check; \
	rm -f $$rec $$chk; \
	if [ $$sim = vl ]; then \
	  $$dir/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +test=$$t +case=$(SDF_BUILD)/cases/$$c \
	      +record=$$rec $$args > $$log 2>&1; rc=$$?; \
	else \
	  $(VVP) -n $$dir/sim.vvp +test=$$t +case=$(SDF_BUILD)/cases/$$c +record=$$rec $$args \
	      > $$log 2>&1; rc=$$?; \
	fi; \
	if [ $$rc -eq 0 ] && grep -q "SIM DONE" $$log && ! grep -q "%Error" $$log; then \
	  $(PYTHON) model/sdf/sdf_check.py $$rec --test $$t $$figs > $$chk 2>&1; rc=$$?; \
	else rc=1; cat $$log | tail -20; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$chk 2>/dev/null; then \
	  cat $$chk 2>/dev/null | tail -12; echo "top sdf $$sim $$t: FAIL"; \
	  if $(call is_known,sdf-top-$$t); then echo "top sdf $$sim $$t: KNOWN FAIL"; exit 0; fi; \
	  exit 1; fi; \
	echo "top sdf $$sim $$t: $$(grep 'TEST PASSED' $$chk) ($$(grep -o 'checks=[0-9]*' $$log) in the bench)"
