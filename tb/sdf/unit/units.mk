# Unit tests of the sigma-delta front end (included by the Makefile): tb/sdf/unit/<name>/ holds
# tb_<name>.sv and files.f. Each runs with the Makefile's unit-test recipe pointed at that folder
# (build, seeds of UNIT_SEEDS, "TEST PASSED" line, known failures); make unit-tests runs them.

SDF_UNIT_TESTS := sdf_rst_sync sdf_sync sdf_clkgen sdf_mdec sdf_capture sdf_integ sdf_comb sdf_cmp sdf_evf \
                  sdf_supervise sdf_fifo sdf_regs

.PHONY: sdf-unit-tests $(addprefix unit-,$(SDF_UNIT_TESTS))

unit-tests: sdf-unit-tests

sdf-unit-tests:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix unit-,$(SDF_UNIT_TESTS))

$(addprefix unit-,$(SDF_UNIT_TESTS)): unit-%:
	$(subst tb/unit/,tb/sdf/unit/,$(unit_recipe))
