# lsc_usp_pair tests (included by tb/lsc/lsc.mk). Scenarios: the engine's top-level bench
# tb/top/tb_top.sv with its DUT swapped for lsc_tb_pair_dut (the pair behind usp_top's pins),
# every test of tb/top/tests.txt with its case and plusargs; each must pass its own checks and
# leave the comparator quiet with the engines' outputs equal at full width. Campaign: single-bit
# flips into either engine, tb/lsc/pair/tb_lsc_campaign.sv, batches of tb/lsc/pair/campaign.txt.

LSC_PAIR_DIR    := $(LSC_BUILD)/pair
LSC_PAIR_TESTS  := $(TOP_TESTS)
LSC_PAIR_RUNS   := $(addprefix lsc-pair-run/,$(LSC_PAIR_TESTS))
LSC_PAIR_TB     := tb/top/usp_axi_mem.sv tb/top/usp_sensor.sv tb/top/usp_tick_gen.sv \
                   tb/top/usp_scoreboard.sv tb/top/usp_interval_mon.sv \
                   tb/lsc/common/lsc_tb_apb.sv tb/lsc/pair/lsc_tb_pair_dut.sv
LSC_PAIR_SVA    := $(LSC_TOP_SVA)
LSC_PAIR_SRC    := $(RTL_SRC) $(TOP_RTL_INC) $(LSC_RTL_SRC) $(LSC_PAIR_FILELIST) rtl/usp_trimmed.f
LSC_CAMP_DIR    := $(LSC_BUILD)/campaign
LSC_CAMP_LIST   := tb/lsc/pair/campaign.txt
LSC_CAMP_BATCHES := $(shell sed -e 's/\#.*//' $(LSC_CAMP_LIST) 2>/dev/null | awk 'NF{print $$1}')
LSC_CAMP_CASES  := $(shell sed -e 's/\#.*//' $(LSC_CAMP_LIST) 2>/dev/null | awk 'NF{print $$2}' | sort -u)
LSC_CAMP_RUNS   := $(addprefix lsc-campaign-run/,$(LSC_CAMP_BATCHES))
LSC_CAMP_TB     := tb/lsc/common/lsc_tb_apb.sv tb/lsc/pair/lsc_tb_mem.sv \
                   tb/lsc/pair/tb_lsc_campaign.sv
LSC_CAMP_DEPS   := $(LSC_CAMP_TB) tb/lsc/pair/lsc_flip_targets.svh tb/lsc/pair/lsc_tb_pair_hier.svh

.PHONY: lsc-pair-tests lsc-pair-build lsc-pair-cases lsc-campaign lsc-campaign-build \
        $(LSC_PAIR_RUNS) $(LSC_CAMP_RUNS)

lsc-pair-cases: $(addprefix $(BUILD)/cases/,$(addsuffix /case.txt,$(sort $(TOP_CASES) $(LSC_CAMP_CASES))))

lsc-pair-build: $(LSC_PAIR_DIR)/sim

# The engine's bench with one line changed: its DUT instance becomes the pair wrapper.
$(LSC_PAIR_DIR)/tb_top_pair.sv: tb/top/tb_top.sv tb/lsc/pair/pair.mk
	@mkdir -p $(LSC_PAIR_DIR)
	@sed -e 's/^  usp_top u_dut (/  lsc_tb_pair_dut u_dut (/' $< > $@
	@test "$$(grep -c '^  lsc_tb_pair_dut u_dut (' $@)" = 1 \
	    || { echo "lsc pair: the DUT instance of tb/top/tb_top.sv was not found"; rm -f $@; exit 1; }

$(LSC_PAIR_DIR)/sim: $(LSC_PAIR_SRC) $(LSC_PAIR_TB) $(LSC_PAIR_SVA) $(LSC_PAIR_DIR)/tb_top_pair.sv \
    tb/lsc/pair/lsc_tb_pair_hier.svh
	@echo "== verilator tb_top through lsc_usp_pair"
	@$(VERILATOR) $(LSC_VL_FLAGS) -f $(LSC_PAIR_FILELIST) +incdir+tb/top +incdir+tb/lsc/pair \
	    $(LSC_PAIR_SVA) $(LSC_PAIR_TB) $(LSC_PAIR_DIR)/tb_top_pair.sv --top-module tb_top \
	    -Mdir $(LSC_PAIR_DIR)/obj -o ../sim > $(LSC_PAIR_DIR)/build.log 2>&1 \
	    || { tail -40 $(LSC_PAIR_DIR)/build.log; echo "tb_top through lsc_usp_pair: BUILD FAIL"; exit 1; }
	@touch $@

lsc-pair-tests: $(LSC_PAIR_RUNS)

# lsc-pair-run/<test>: the engine test's own pass line, then the wrapper's summary with samples
# compared; a test of tests/known_failures.txt (lsc-pair-<test>) that fails is KNOWN FAIL.
$(LSC_PAIR_RUNS): lsc-pair-run/%: lsc-pair-build lsc-pair-cases
	@t=$*; $(top_parse); \
	log=$(LSC_PAIR_DIR)/$$t.log; \
	$(LSC_PAIR_DIR)/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +test=$$t \
	    +case=$(BUILD)/cases/$$c $$args > $$log 2>&1; rc=$$?; \
	n=$$(sed -n 's/^lsc pair: .* \([0-9]*\) samples compared by the bench.*0 differing$$/\1/p' $$log); \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log || [ -z "$$n" ] || [ "$$n" -le 0 ]; then \
	  tail -20 $$log; echo "pair lsc $$t: FAIL (rc=$$rc)"; \
	  if $(call is_known,lsc-pair-$$t); then echo "pair lsc $$t: KNOWN FAIL"; exit 0; fi; exit 1; fi; \
	echo "pair lsc $$t: $$(grep 'TEST PASSED' $$log) ($$n samples compared, no mismatch)"

# ------------------------------------------------------------------ fault campaign
lsc-campaign-build: $(LSC_CAMP_DIR)/sim

$(LSC_CAMP_DIR)/sim: $(LSC_PAIR_SRC) $(LSC_CAMP_DEPS) tb/lsc/pair/pair.mk
	@mkdir -p $(LSC_CAMP_DIR)
	@echo "== verilator tb_lsc_campaign"
	@$(VERILATOR) $(LSC_VL_FLAGS) -Wno-MULTIDRIVEN -f $(LSC_PAIR_FILELIST) +incdir+tb/lsc/pair \
	    $(LSC_CAMP_TB) --top-module tb_lsc_campaign -Mdir $(LSC_CAMP_DIR)/obj -o ../sim \
	    > $(LSC_CAMP_DIR)/build.log 2>&1 \
	    || { tail -40 $(LSC_CAMP_DIR)/build.log; echo "tb_lsc_campaign: BUILD FAIL"; exit 1; }
	@touch $@

# lsc-campaign-run/<batch>: fields of campaign.txt: batch, case, plusargs (+seed, +first,
# +flips). Pass: exit 0 and the batch's "TEST PASSED" line (no undetected flip).
$(LSC_CAMP_RUNS): lsc-campaign-run/%: lsc-campaign-build lsc-pair-cases
	@b=$*; line=$$(sed -e 's/\#.*//' $(LSC_CAMP_LIST) | awk -v b=$$b '$$1==b'); \
	c=$$(echo "$$line" | awk '{print $$2}'); \
	args=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) printf "%s ", $$i}'); \
	log=$(LSC_CAMP_DIR)/$$b.log; \
	$(LSC_CAMP_DIR)/sim $(VL_RUN_FLAGS) +verilator+seed+1 +case=$(BUILD)/cases/$$c $$args \
	    > $$log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	  grep -E "UNDETECTED|SPURIOUS|LATENCY" $$log | head; tail -8 $$log; \
	  echo "campaign lsc $$b: FAIL (rc=$$rc)"; \
	  if $(call is_known,lsc-campaign-$$b); then echo "campaign lsc $$b: KNOWN FAIL"; exit 0; fi; \
	  exit 1; fi; \
	echo "campaign lsc $$b: $$(grep '^CAMPAIGN flips' $$log)"

# lsc-campaign: every batch, then the totals and the latency distribution over all of them.
lsc-campaign:
	@$(MAKE) --no-print-directory -j$(JOBS) $(LSC_CAMP_RUNS)
	@cat $(addprefix $(LSC_CAMP_DIR)/,$(addsuffix .log,$(LSC_CAMP_BATCHES))) | awk ' \
	  /^CAMPAIGN flips/ {n++; f += $$3; d += $$5; m += $$7; u += $$9; s += $$11; l += $$13} \
	  /^CAMPAIGN class/ {cf[$$3] += $$5; cd[$$3] += $$7} \
	  /^CAMPAIGN side/ {sf[$$3] += $$5; sd[$$3] += $$7} \
	  /^CAMPAIGN latency/ {lat[$$3 " " $$4] += $$6} \
	  END { if (n != $(words $(LSC_CAMP_BATCHES))) {print "campaign lsc: " n " batch summaries, expected $(words $(LSC_CAMP_BATCHES))"; exit 1} \
	    split("register-file accumulators sequencer controller bus-masters", cn, " "); \
	    printf "campaign lsc: %d flips, %d detected, %d masked (%d of them leave a reset register different at the end), %d undetected, %d spurious\n", f, d, m, l, u, s; \
	    printf "campaign lsc: detected %d of %d non-masked flips (%.1f %%)\n", d, f - m, (f - m) ? 100.0 * d / (f - m) : 0; \
	    for (c = 0; c < 5; c++) printf "campaign lsc: class %-13s %4d flips, %4d detected\n", cn[c + 1], cf[c], cd[c]; \
	    for (k in sf) printf "campaign lsc: %s engine %d flips, %d detected\n", k, sf[k], sd[k]; \
	    for (k in lat) printf "campaign lsc: latency %s: %d flips\n", k, lat[k]; \
	    if (u != 0 || s != 0 || d + m != f || f < 500) exit 1; \
	    print "campaign lsc: TEST PASSED" }' \
	  || { echo "campaign lsc: FAIL"; exit 1; }
