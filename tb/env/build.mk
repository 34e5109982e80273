# Envelope demodulator lint, elaboration, synthesis and timing (included by the Makefile).
# lint-env: Verilator -Wall and slang -Wextra on rtl/env/env.f (the Makefile's lint target runs
# verible's format check on rtl/env); elab-env: Yosys structural checks and the generic cell
# count (flow/env_elab.tcl); env-synth: the stock flow's synthesis of env_top on two cores and
# its cell count; env-sta: OpenSTA on that netlist before placement, ideal clocks, data pins
# only: setup at the slow corner, hold of the port paths at the fast corner; fails on a warning
# or a negative setup slack.
.PHONY: lint-env elab-env env-synth env-sta
lint: lint-env
elab: elab-env

ENV_FILELIST := rtl/env/env.f

lint-env:
	@echo "== verilator --lint-only -Wall (env)"
	@$(VERILATOR) --lint-only -Wall $(VL_LINT_WAIVERS) -f $(ENV_FILELIST) --top-module env_top
	@echo "== slang (env)"
	@$(SLANG) -q -f $(ENV_FILELIST) --top env_top -Wextra $(SLANG_LINT_WAIVERS) --error-limit=0
	@echo "lint-env: PASS"

elab-env:
	@mkdir -p $(BUILD)/elab
	@echo "== yosys elaboration checks (env)"
	@$(YOSYS) -q -l $(BUILD)/elab/env.log -c flow/env_elab.tcl || { echo "elab-env: FAIL"; exit 1; }
	@cells=$$(awk '/^ +[0-9]+ +cells$$/ {print $$1}' $(BUILD)/elab/env.cells.txt | tail -1); \
	  test -n "$$cells" || { echo "elab-env: no cell count in $(BUILD)/elab/env.cells.txt"; exit 1; }; \
	  echo "elab-env: env_top $$cells cells (generic, flat)"
	@echo "elab-env: PASS"

ENV_SYNTH    := $(BUILD)/env_synth
ENV_PLATFORM := ihp-sg13g2
ENV_NETLIST  := $(ENV_SYNTH)/results/$(ENV_PLATFORM)/env_top/base/1_2_yosys.v
ENV_STAT     := $(ENV_SYNTH)/reports/$(ENV_PLATFORM)/env_top/base/synth_stat.txt
ENV_SLOW_LIB  = $(FLOW_HOME)/platforms/$(ENV_PLATFORM)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
ENV_FAST_LIB  = $(FLOW_HOME)/platforms/$(ENV_PLATFORM)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib

env-synth:
	@test -n "$(FLOW_HOME)" || { echo "env-synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(ENV_SYNTH)
	$(MAKE) -C $(ENV_SYNTH) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/env/config.mk \
	    REPO_ROOT=$(CURDIR) NUM_CORES=2 WORK_HOME=$(CURDIR)/$(ENV_SYNTH) synth
	@cells=$$(awk '/^ +[0-9]+ +[^ ]+ +cells$$/ {print $$1}' $(ENV_STAT) | tail -1); \
	  bufs=$$(awk '/^ +[0-9]+ +[^ ]+ +sg13g2_buf_/ {n += $$1} END {print n + 0}' $(ENV_STAT)); \
	  flops=$$(awk '/^ +[0-9]+ +[^ ]+ +sg13g2_s?dfr/ {n += $$1} END {print n + 0}' $(ENV_STAT)); \
	  area=$$(awk '/Chip area/ {print $$NF}' $(ENV_STAT) | tail -1); \
	  test -n "$$cells" -a -n "$$area" \
	    || { echo "env-synth: no cell count in $(ENV_STAT)"; exit 1; }; \
	  echo "env-synth: env_top $$cells cells ($$bufs buffers, $$flops flops), $$area um2"

env-sta: env-synth
	@NETLIST=$(ENV_NETLIST) LIBERTY=$(ENV_SLOW_LIB) LIBERTY_FAST=$(ENV_FAST_LIB) \
	    $(STA) -no_splash -exit flow/env/sta.tcl > $(ENV_SYNTH)/sta.log 2>&1 \
	    || { tail -20 $(ENV_SYNTH)/sta.log; echo "env-sta: FAIL"; exit 1; }
	@sed -n '/== worst setup path/,/== worst hold path/p' $(ENV_SYNTH)/sta.log | head -120
	@! grep -E '^(Warning|Error)' $(ENV_SYNTH)/sta.log \
	    || { echo "env-sta: FAIL (the warnings above)"; exit 1; }
	@test "$$(grep -c '^env-sta: worst' $(ENV_SYNTH)/sta.log)" -eq 3 \
	    || { echo "env-sta: not every slack line"; exit 1; }
	@grep "^env-sta: worst" $(ENV_SYNTH)/sta.log
