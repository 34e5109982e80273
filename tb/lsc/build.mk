# Lockstep comparator build fragment (included by the Makefile): lint and elaboration checks of
# lsc_top and of the engine pair lsc_usp_pair, hooked into lint and elab; lsc-synth, the stock
# flow's synthesis of lsc_top at the pair's width and groups (two cores; the two trees stay
# modules of their own, and the counts are the design totals), and lsc-sta, OpenSTA on that
# netlist before placement, ideal clocks, data pins only: setup at the slow corner, hold of the
# port paths at the fast corner; fails on a warning or a negative setup slack.
.PHONY: lint-lsc elab-lsc lsc-synth lsc-sta
lint: lint-lsc
elab: elab-lsc

# top module and its file list
LSC_LINT_TOPS := lsc_top:rtl/lsc/lsc.f lsc_usp_pair:rtl/lsc/lsc_usp_pair.f

lint-lsc:
	@for t in $(LSC_LINT_TOPS); do \
	  top=$${t%%:*}; list=$${t#*:}; \
	  echo "== verilator --lint-only -Wall ($$top)"; \
	  $(VERILATOR) --lint-only -Wall $(VL_LINT_WAIVERS) -f $$list --top-module $$top || exit 1; \
	  echo "== slang ($$top)"; \
	  $(SLANG) -q -f $$list --top $$top -Wextra $(SLANG_LINT_WAIVERS) --error-limit=0 || exit 1; \
	done
	@echo "lint-lsc: PASS"

# The engine pair's SRAM views come from PDK_ROOT, as in the engine's elaboration.
LSC_ELAB := $(BUILD)/elab
elab-lsc:
	@test -n "$(PDK_ROOT)" || { echo "elab-lsc: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(LSC_ELAB)
	@echo "== yosys elaboration checks (lsc_top, lsc_usp_pair)"
	@PDK_ROOT=$(PDK_ROOT) $(YOSYS) -q -l $(LSC_ELAB)/lsc.log -c flow/lsc/elab.tcl \
	    || { echo "elab-lsc: FAIL (see $(LSC_ELAB)/lsc.log)"; exit 1; }
	@for t in lsc:lsc_top lsc_usp_pair:lsc_usp_pair; do \
	  f=$(LSC_ELAB)/$${t%%:*}.cells.txt; \
	  cells=$$(awk '/^ +[0-9]+ +cells$$/ {n = $$1} END {print n}' $$f 2>/dev/null); \
	  test -n "$$cells" || { echo "elab-lsc: no cell count in $$f"; exit 1; }; \
	  printf "%-14s %8d cells (Yosys generic, design total)\n" $${t#*:} $$cells; \
	done
	@echo "elab-lsc: PASS"

LSC_SYNTH    := $(BUILD)/lsc_synth
LSC_PLATFORM := ihp-sg13g2
LSC_NETLIST  := $(LSC_SYNTH)/results/$(LSC_PLATFORM)/lsc_top/base/1_2_yosys.v
LSC_STAT     := $(LSC_SYNTH)/reports/$(LSC_PLATFORM)/lsc_top/base/synth_stat.txt
LSC_SLOW_LIB  = $(FLOW_HOME)/platforms/$(LSC_PLATFORM)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
LSC_FAST_LIB  = $(FLOW_HOME)/platforms/$(LSC_PLATFORM)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
lsc-synth:
	@test -n "$(FLOW_HOME)" || { echo "lsc-synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(LSC_SYNTH)
	$(MAKE) -C $(LSC_SYNTH) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/lsc/config.mk \
	    REPO_ROOT=$(CURDIR) NUM_CORES=2 WORK_HOME=$(CURDIR)/$(LSC_SYNTH) synth
	@cells=$$(awk '/^ +[0-9]+ +[^ ]+ +cells$$/ {print $$1}' $(LSC_STAT) | tail -1); \
	  bufs=$$(awk '/=== design hierarchy ===/ {n = 0} \
	      /^ +[0-9]+ +[^ ]+ +sg13g2_buf_/ {n += $$1} END {print n + 0}' $(LSC_STAT)); \
	  flops=$$(awk '/=== design hierarchy ===/ {n = 0} \
	      /^ +[0-9]+ +[^ ]+ +sg13g2_s?dfr/ {n += $$1} END {print n + 0}' $(LSC_STAT)); \
	  area=$$(awk '/Chip area/ {print $$NF}' $(LSC_STAT) | tail -1); \
	  test -n "$$cells" -a -n "$$area" \
	    || { echo "lsc-synth: no cell count in $(LSC_STAT)"; exit 1; }; \
	  echo "lsc-synth: lsc_top $$cells cells ($$bufs buffers, $$flops flops), $$area um2"

lsc-sta: lsc-synth
	@NETLIST=$(LSC_NETLIST) LIBERTY=$(LSC_SLOW_LIB) LIBERTY_FAST=$(LSC_FAST_LIB) \
	    $(STA) -no_splash -exit flow/lsc/sta.tcl > $(LSC_SYNTH)/sta.log 2>&1 \
	    || { tail -20 $(LSC_SYNTH)/sta.log; echo "lsc-sta: FAIL"; exit 1; }
	@sed -n '/== worst setup path/,/== worst hold path/p' $(LSC_SYNTH)/sta.log | head -120
	@! grep -E '^(Warning|Error)' $(LSC_SYNTH)/sta.log \
	    || { echo "lsc-sta: FAIL (the warnings above)"; exit 1; }
	@test "$$(grep -c '^lsc-sta: worst' $(LSC_SYNTH)/sta.log)" -eq 3 \
	    || { echo "lsc-sta: not every slack line"; exit 1; }
	@grep "^lsc-sta: worst" $(LSC_SYNTH)/sta.log
