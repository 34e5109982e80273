# System tests (included by tb/bea/bea.mk; part of bea-tests): the engine's trimmed build
# (rtl/usp_trimmed.f) with its AXI4 memory, sensor, tick and interval models from tb/top, and
# bea_top on the engine's write channels, in one Verilator build with the alarm's bound
# checkers. Each run's record is judged by model/bea/bea_check.py with the engine case.

SYS_BUILD     := $(BUILD)/sys
SYS_LIST      := tb/sys/tests.txt
SYS_TB_FILES  := tb/top/usp_axi_mem.sv tb/top/usp_sensor.sv tb/top/usp_tick_gen.sv \
                 tb/top/usp_interval_mon.sv tb/bea/top/bea_tb_apb.sv tb/bea/top/bea_tb_axmon.sv \
                 tb/bea/top/bea_tb_wdog.sv tb/sys/tb_sys.sv
SYS_SVA_FILES := $(filter-out tb/bea/top/tb_bea_top_sva.sv,$(BEA_SVA_FILES)) tb/sys/tb_sys_sva.sv
SYS_TESTS     := $(shell sed -e 's/\#.*//' $(SYS_LIST) 2>/dev/null | awk 'NF{print $$1}')
SYS_RUNS      := $(addprefix sys-run/,$(SYS_TESTS))

# shell fragment: from test name $$t set c (engine case), s (seed), n (ticks), args, figs
sys_parse = line=$$(sed -e 's/\#.*//' $(SYS_LIST) | awk -v t=$$t '$$1==t'); \
	c=$$(echo "$$line" | awk '{print $$2}'); s=$$(echo "$$line" | awk '{print $$3}'); \
	n=$$(echo "$$line" | awk '{print $$4}'); \
	args=$$(echo "$$line" | awk '{for (i = 5; i <= NF; i++) if ($$i ~ /^\+/) printf "%s ", $$i}'); \
	figs=$$(echo "$$line" | awk '{for (i = 5; i <= NF; i++) if ($$i !~ /^\+/) printf "--expect %s ", $$i}')

.PHONY: bea-sys-tests sys-build $(SYS_RUNS)

bea-sys-tests:
	@$(MAKE) --no-print-directory sys-build
	@$(MAKE) --no-print-directory -j$(JOBS) $(SYS_RUNS)
	@echo "bea-sys-tests: PASS"

sys-build: $(SYS_BUILD)/sim

$(SYS_BUILD)/sim: $(RTL_SRC) $(TOP_RTL_INC) rtl/usp_trimmed.f $(BEA_RTL_SRC) $(BEA_FILELIST) \
    $(SYS_TB_FILES) $(SYS_SVA_FILES) tb/sys/sys.mk
	@mkdir -p $(SYS_BUILD)
	@echo "== verilator tb_sys"
	@$(VERILATOR) $(BEA_VL_FLAGS) -f rtl/usp_trimmed.f -f $(BEA_FILELIST) +incdir+tb/top \
	    +define+BEA_TB_SVA $(SYS_SVA_FILES) $(SYS_TB_FILES) --top-module tb_sys \
	    -Mdir $(SYS_BUILD)/obj -o ../sim > $(SYS_BUILD)/build.log 2>&1 \
	    || { tail -40 $(SYS_BUILD)/build.log; echo "tb_sys (verilator): BUILD FAIL"; exit 1; }
	@touch $@

$(SYS_RUNS): $(SYS_BUILD)/sim

# sys-run/<test>: the engine case, then the alarm settings, the run ("SIM DONE"), then the
# scoreboard ("TEST PASSED" with every figure met).
$(SYS_RUNS): sys-run/%:
	@t=$*; $(sys_parse); \
	dir=$(SYS_BUILD)/$$t; mkdir -p $$dir; log=$$dir/run.log; rec=$$dir/run.rec; chk=$$dir/run.check; \
	rm -f $$rec $$chk; \
	$(PYTHON) model/usp_cases.py $$c $$dir/case > $$dir/case.log 2>&1 \
	  || { cat $$dir/case.log; echo "system $$t: FAIL (engine case)"; exit 1; }; \
	stride=$$(echo "$$args" | tr ' ' '\n' | sed -n 's/^+stride=//p'); stride=$${stride:-64}; \
	$(PYTHON) model/bea/bea_sys_cases.py $$dir/case $$s $$n $$stride $$dir/cfg.txt \
	  || { echo "system $$t: FAIL (alarm settings)"; exit 1; }; \
	$(SYS_BUILD)/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s +test=$$t +case=$$dir/case \
	    +cfg=$$dir/cfg.txt +record=$$rec +ticks=$$n $$args > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "SIM DONE" $$log && ! grep -q "%Error" $$log; then \
	  $(PYTHON) model/bea/bea_check.py $$rec --test $$t --engine $$dir/case $$figs > $$chk 2>&1; \
	  rc=$$?; \
	else rc=1; tail -20 $$log; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$chk 2>/dev/null; then \
	  tail -12 $$chk 2>/dev/null; echo "top sys vl $$t: FAIL"; \
	  if $(call is_known,sys-$$t); then echo "top sys vl $$t: KNOWN FAIL"; exit 0; fi; \
	  exit 1; fi; \
	echo "top sys vl $$t: $$(grep 'TEST PASSED' $$chk) ($$(grep -o 'checks=[0-9]*' $$log) in the bench)"
