# Sigma-delta front end part of the formal target, included by formal/formal.mk: the proofs
# formal/sdf_<unit>.sby and the Verilator runs of their concurrent-SVA twins, benches in
# tb/sdf/unit/formal_sva_<unit>/ (top tb_sdf_formal_sva_<unit>), with the pass rules of the
# engine's: a proof passes only with status PASS, a bench only with exit 0 and "TEST PASSED".

FORMAL_PROOFS  += sdf_fifo sdf_regs sdf_cmp sdf_comb sdf_shadow
SDF_FORMAL_SVA := formal_sva_fifo formal_sva_regs formal_sva_cmp formal_sva_comb formal_sva_shadow

.PHONY: $(addprefix unit-sdf_,$(SDF_FORMAL_SVA))

formal-sva: $(addprefix unit-sdf_,$(SDF_FORMAL_SVA))

# unit-sdf_formal_sva_<unit>: the Makefile's unit-test recipe pointed at the bench folder.
$(addprefix unit-sdf_,$(SDF_FORMAL_SVA)): unit-%:
	$(subst tb/unit/sdf_,tb/sdf/unit/,$(unit_recipe))
