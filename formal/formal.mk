# ubiety-spectra formal target, included by the Makefile. `make formal` runs every SymbiYosys
# proof in formal/ and the Verilator runs of the concurrent-SVA twins of its properties
# (tb/unit/formal_sva_<unit>/; the twin of the latency proof is bound in the top-level runs,
# tb/top/tb_latency_sva.sv). A proof passes only with status PASS: a failed, undecided
# (UNKNOWN) or aborted proof fails the target. Use -j to run the proofs in parallel.

SBY          ?= sby
FORMAL_BUILD := $(BUILD)/formal
FORMAL_PROOFS := axi_rd axi_wr ctrl seq seq_stack seq_stack_cover loader \
                 latency latency_body latency_b16 latency_b32 latency_cover
FORMAL_SVA    := axi_rd axi_wr ctrl seq loader
# the sigma-delta front end's proofs and twins
-include formal/sdf.mk
# the companion blocks' proofs and twins
-include $(foreach b,$(COMPANIONS),formal/$(b).mk)

.PHONY: formal formal-proofs formal-sva $(addprefix formal-,$(FORMAL_PROOFS)) \
        $(addprefix unit-formal_sva_,$(FORMAL_SVA))

formal: formal-proofs formal-sva
	@echo "formal: PASS"

formal-proofs: $(addprefix formal-,$(FORMAL_PROOFS))

formal-sva: $(addprefix unit-formal_sva_,$(FORMAL_SVA))

# formal-<proof>: run formal/<proof>.sby in build/formal/<proof>; sby resolves the [files]
# paths from the formal/ folder.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "== formal-$*"
	@start=$$(date +%s); \
	( cd formal && $(SBY) -f $*.sby -d ../$(FORMAL_BUILD)/$* > ../$(FORMAL_BUILD)/$*.log 2>&1 ); \
	rc=$$?; secs=$$(( $$(date +%s) - start )); \
	status=$$(awk 'NR==1{print $$1}' $(FORMAL_BUILD)/$*/status 2>/dev/null); \
	if [ $$rc -ne 0 ] || [ "$$status" != "PASS" ]; then \
	  grep -E "summary|DONE" $(FORMAL_BUILD)/$*.log | tail -12; \
	  echo "formal-$*: FAIL (status=$${status:-none}, rc=$$rc, $${secs}s)"; exit 1; fi; \
	echo "formal-$*: PASS ($${secs}s)"

# unit-formal_sva_<unit>: the Makefile's unit-test recipe (build, seeds, pass line).
$(addprefix unit-formal_sva_,$(FORMAL_SVA)): unit-%:
	$(unit_recipe)
