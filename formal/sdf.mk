# Sigma-delta front end part of the formal target, included by formal/formal.mk: the proofs
# formal/sdf_<unit>.sby and the Verilator runs of their concurrent-SVA twins, benches in
# tb/sdf/unit/formal_sva_<unit>/ (make unit-sdf_formal_sva_<unit>), with the pass rules of the
# engine's: a proof passes only with status PASS, a bench only with exit 0 and "TEST PASSED".

FORMAL_PROOFS  += sdf_fifo sdf_regs sdf_cmp
SDF_FORMAL_SVA := formal_sva_fifo formal_sva_regs formal_sva_cmp

.PHONY: $(addprefix unit-sdf_,$(SDF_FORMAL_SVA))

formal-sva: $(addprefix unit-sdf_,$(SDF_FORMAL_SVA))

# unit-sdf_<bench>: build tb/sdf/unit/<bench> (top tb_sdf_<bench>) and run every seed of
# UNIT_SEEDS, as the Makefile's unit-test recipe does for tb/unit/.
define sdf_formal_sva_recipe
	@mkdir -p $(BUILD)/sdf/unit/$*
	@echo "== unit-sdf_$*"
	@$(VERILATOR) $(VL_TB_FLAGS) -f tb/sdf/unit/$*/files.f --top-module tb_sdf_$* \
	    -Mdir $(BUILD)/sdf/unit/$*/obj -o ../sim > $(BUILD)/sdf/unit/$*/build.log 2>&1 \
	    || { tail -40 $(BUILD)/sdf/unit/$*/build.log; echo "unit-sdf_$*: BUILD FAIL"; \
	         if $(call is_known,unit-sdf_$*); then echo "unit-sdf_$*: KNOWN FAIL"; exit 0; fi; \
	         exit 1; }
	@for s in $(UNIT_SEEDS); do \
	  log=$(BUILD)/sdf/unit/$*/seed$$s.log; \
	  $(BUILD)/sdf/unit/$*/sim $(VL_RUN_FLAGS) +verilator+seed+$$s +seed=$$s > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q "TEST PASSED" $$log; then \
	    tail -30 $$log; echo "unit-sdf_$* seed $$s: FAIL (rc=$$rc)"; \
	    if $(call is_known,unit-sdf_$*); then echo "unit-sdf_$*: KNOWN FAIL"; continue; fi; \
	    exit 1; fi; \
	  grep "TEST PASSED" $$log | sed -e "s/^/unit-sdf_$* seed $$s: /"; \
	done
endef

$(addprefix unit-sdf_,$(SDF_FORMAL_SVA)): unit-sdf_%:
	$(sdf_formal_sva_recipe)
