# Mutation testing (included by the Makefile): every fault of tests/mutants/mutants.tsv applied to
# its own copy under build/mutants/<id>/ and run against its test, MUT_JOBS copies in parallel.
# Directed tests that exist to kill mutants (alu_mut, axi_rd_mut) are in the Makefile's UNIT_TESTS.
MUT_JOBS     ?= $(JOBS)

.PHONY: mutants

mutants:
	@MUT_JOBS=$(MUT_JOBS) bash tests/mutants/run_mutants.sh
