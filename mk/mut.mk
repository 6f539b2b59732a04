# ============================================================================
# mut.mk : mutant runs
# ============================================================================

MUT_BUILD    := $(BUILD)/mut

# the mutants of every unit whose own tests pass run with the tests
TESTS += mutants

.PHONY: run-mutants

# ============================================================================
# Mutants
# ============================================================================

# tests of the enabled mutant rows and of the fix removals
MUT_TESTS := $(sort $(shell \
  awk -F'\t' 'NR == FNR { sub(/[ \t]+$$/, ""); on[$$0] = 1; next } \
               !/^\#/ && ($$2 in on) { print $$6 }' dv/mutants/enabled.txt dv/mutants/table.tsv; \
  awk -F'\t' '!/^\#/ && $$1 != "id" { print $$3 }' dv/mutants/removals.tsv))

# Each mutant copy starts from the tree's own build of its test binary, so
# these builds come first. A failed build leaves the copies to build alone.
TEST_BUILD_mutants = $(sort $(foreach t,$(MUT_TESTS),$(TEST_BUILD_$(t))))

# as many mutants at once as make test has job slots
run-mutants:
	+@$(MAKE) -k --no-print-directory $(TEST_BUILD_mutants) > /dev/null 2>&1 \
	  || echo "some test binaries did not build, their mutants build from the start"
	+@MUT_JOBS=$(JOBS) VL_RUNTIME=$(VL_RUNTIME) dv/mutants/run --enabled
