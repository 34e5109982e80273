# Band-energy alarm lint, elaboration, synthesis and timing (included by the Makefile).
# lint-bea: Verilator -Wall and slang -Wextra on rtl/bea/bea.f (the Makefile's lint target runs
# verible's format check on rtl/bea); elab-bea: Yosys structural checks and the generic cell
# count (flow/bea/elab.tcl); bea-synth: the stock flow's synthesis of bea_top on two cores and
# its cell count; bea-sta: OpenSTA on that netlist before placement, ideal clocks, data pins
# only: setup at the slow corner, hold of the port paths at the fast corner; fails on a warning
# or a negative setup slack.
.PHONY: lint-bea elab-bea bea-synth bea-sta
lint: lint-bea
elab: elab-bea

BEA_FILELIST := rtl/bea/bea.f

lint-bea:
	@echo "== verilator --lint-only -Wall (bea)"
	@$(VERILATOR) --lint-only -Wall $(VL_LINT_WAIVERS) -f $(BEA_FILELIST) --top-module bea_top
	@echo "== slang (bea)"
	@$(SLANG) -q -f $(BEA_FILELIST) --top bea_top -Wextra $(SLANG_LINT_WAIVERS) --error-limit=0
	@echo "lint-bea: PASS"

elab-bea:
	@mkdir -p $(BUILD)/elab
	@echo "== yosys elaboration checks (bea)"
	@$(YOSYS) -q -l $(BUILD)/elab/bea.log -c flow/bea/elab.tcl || { echo "elab-bea: FAIL"; exit 1; }
	@cells=$$(awk '/^ +[0-9]+ +cells$$/ {print $$1}' $(BUILD)/elab/bea.cells.txt | tail -1); \
	  test -n "$$cells" || { echo "elab-bea: no cell count in $(BUILD)/elab/bea.cells.txt"; exit 1; }; \
	  echo "elab-bea: bea_top $$cells cells (generic, flat)"
	@echo "elab-bea: PASS"

BEA_SYNTH    := $(BUILD)/bea_synth
BEA_PLATFORM := ihp-sg13g2
BEA_NETLIST  := $(BEA_SYNTH)/results/$(BEA_PLATFORM)/bea_top/base/1_2_yosys.v
BEA_STAT     := $(BEA_SYNTH)/reports/$(BEA_PLATFORM)/bea_top/base/synth_stat.txt
BEA_SLOW_LIB  = $(FLOW_HOME)/platforms/$(BEA_PLATFORM)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
BEA_FAST_LIB  = $(FLOW_HOME)/platforms/$(BEA_PLATFORM)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib

bea-synth:
	@test -n "$(FLOW_HOME)" || { echo "bea-synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BEA_SYNTH)
	$(MAKE) -C $(BEA_SYNTH) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/bea/config.mk \
	    REPO_ROOT=$(CURDIR) NUM_CORES=2 WORK_HOME=$(CURDIR)/$(BEA_SYNTH) synth
	@cells=$$(awk '/^ +[0-9]+ +[^ ]+ +cells$$/ {print $$1}' $(BEA_STAT) | tail -1); \
	  bufs=$$(awk '/^ +[0-9]+ +[^ ]+ +sg13g2_buf_/ {n += $$1} END {print n + 0}' $(BEA_STAT)); \
	  flops=$$(awk '/^ +[0-9]+ +[^ ]+ +sg13g2_s?dfr/ {n += $$1} END {print n + 0}' $(BEA_STAT)); \
	  area=$$(awk '/Chip area/ {print $$NF}' $(BEA_STAT) | tail -1); \
	  test -n "$$cells" -a -n "$$area" \
	    || { echo "bea-synth: no cell count in $(BEA_STAT)"; exit 1; }; \
	  echo "bea-synth: bea_top $$cells cells ($$bufs buffers, $$flops flops), $$area um2"

bea-sta: bea-synth
	@NETLIST=$(BEA_NETLIST) LIBERTY=$(BEA_SLOW_LIB) LIBERTY_FAST=$(BEA_FAST_LIB) \
	    $(STA) -no_splash -exit flow/bea/sta.tcl > $(BEA_SYNTH)/sta.log 2>&1 \
	    || { tail -20 $(BEA_SYNTH)/sta.log; echo "bea-sta: FAIL"; exit 1; }
	@sed -n '/== worst setup path/,/== worst hold path/p' $(BEA_SYNTH)/sta.log | head -120
	@! grep -E '^(Warning|Error)' $(BEA_SYNTH)/sta.log \
	    || { echo "bea-sta: FAIL (the warnings above)"; exit 1; }
	@test "$$(grep -c '^bea-sta: worst' $(BEA_SYNTH)/sta.log)" -eq 3 \
	    || { echo "bea-sta: not every slack line"; exit 1; }
	@grep "^bea-sta: worst" $(BEA_SYNTH)/sta.log
