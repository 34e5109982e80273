# Envelope demodulator part of the formal target, included by formal/formal.mk: the proofs
# formal/env_<unit>.sby and the Verilator runs of their concurrent-SVA twins, benches in
# tb/env/unit/formal_sva_<unit>/ (top tb_env_formal_sva_<unit>), with the pass rules of the
# engine's: a proof passes only with status PASS, a bench only with exit 0 and "TEST PASSED".

FORMAL_PROOFS  += env_fifo env_regs env_seq
ENV_FORMAL_SVA := formal_sva_fifo formal_sva_regs formal_sva_seq

.PHONY: $(addprefix unit-env_,$(ENV_FORMAL_SVA))

formal-sva: $(addprefix unit-env_,$(ENV_FORMAL_SVA))

# unit-env_formal_sva_<unit>: the Makefile's unit-test recipe pointed at the bench folder.
$(addprefix unit-env_,$(ENV_FORMAL_SVA)): unit-%:
	$(subst tb/unit/env_,tb/env/unit/,$(unit_recipe))
