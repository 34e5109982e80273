# Band-energy alarm part of the formal target, included by formal/formal.mk: the proofs
# formal/bea_<unit>.sby (tap, levels, register bank) and the Verilator runs of their
# concurrent-SVA twins, benches in tb/bea/unit/formal_sva_<unit>/ (top
# tb_bea_formal_sva_<unit>), with the pass rules of the engine's: a proof passes only with
# status PASS, a bench only with exit 0 and "TEST PASSED".

FORMAL_PROOFS  += bea_tap bea_level bea_regs
BEA_FORMAL_SVA := formal_sva_axitap formal_sva_level formal_sva_regs

.PHONY: $(addprefix unit-bea_,$(BEA_FORMAL_SVA))

formal-sva: $(addprefix unit-bea_,$(BEA_FORMAL_SVA))

# unit-bea_formal_sva_<unit>: the Makefile's unit-test recipe pointed at the bench folder.
$(addprefix unit-bea_,$(BEA_FORMAL_SVA)): unit-%:
	$(subst tb/unit/bea_,tb/bea/unit/,$(unit_recipe))
