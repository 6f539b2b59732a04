# ============================================================================
# cov.mk : line, branch and cover point coverage of the test runs
# ============================================================================

COV_GOAL       := 90
COV_EXCLUSIONS := dv/cov/exclusions.tsv

# checks that run no instrumented simulation
COV_NONE  := lint_verilator lint_slang elab_yosys mutants formal formal_sva ref_model_selftest \
             regs_header coverage
COV_TESTS  = $(filter-out $(COV_NONE),$(sort $(TESTS)))

# dv/run_tests starts the coverage test after every other test of its run
TESTS += coverage

.PHONY: coverage run-coverage

# every test that writes coverage data, then the merge and check
coverage:
	@dv/run_tests -j $(JOBS) $(COV_TESTS) coverage

run-coverage:
	@mk/coverage $(COV_DATA) $(COV_DIR)/report $(COV_EXCLUSIONS) $(COV_GOAL)
