# Lockstep comparator part of the formal target, included by formal/formal.mk: the proofs
# formal/lsc_<proof>.sby over the comparator's units (formal/lsc_core.svh) and over lsc_top
# with its register bank (formal/lsc_top_props.sv), and the Verilator
# runs of their concurrent-SVA twins (tb/checkers/lsc_formal_sva.sv), benches in
# tb/lsc/unit/formal_sva_<proof>/, with the engine's pass rules.

FORMAL_PROOFS  += lsc_latency lsc_tworail lsc_selftest lsc_top
LSC_FORMAL_SVA := formal_sva_latency formal_sva_tworail formal_sva_selftest formal_sva_top

.PHONY: formal-lsc $(addprefix unit-lsc_,$(LSC_FORMAL_SVA))

formal-sva: $(addprefix unit-lsc_,$(LSC_FORMAL_SVA))

# formal-lsc: the block's proofs and twins alone
formal-lsc: formal-lsc_latency formal-lsc_tworail formal-lsc_selftest formal-lsc_top \
    $(addprefix unit-lsc_,$(LSC_FORMAL_SVA))

# unit-lsc_formal_sva_<proof>: the Makefile's unit-test recipe pointed at the bench folder.
$(addprefix unit-lsc_,$(LSC_FORMAL_SVA)): unit-%:
	$(subst tb/unit/lsc_,tb/lsc/unit/,$(unit_recipe))
