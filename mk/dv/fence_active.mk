# ============================================================================
# fence_active.mk : top-level tests of an agent fenced in traffic
# ============================================================================

DV_TESTS += fence_active_random fence_stalled_random fence_gets_behind_miss

# ============================================================================
# Extra fixed seeds
# ============================================================================

# each seed is a test of its own, made by the seed rule of mk/dv.mk
DV_SEEDS_fence_active_random  := 2 3
DV_SEEDS_fence_stalled_random := 2
DV_SEED_RANDOM                += fence_active_random fence_stalled_random

# ============================================================================
# fence_active_random at 2,048 sets
# ============================================================================

# The full-size testbench binary of maint_all_cycles_full. Each release sweep
# takes about 45,000 cycles there, so the watchdog is moved. Not in TESTS.
.PHONY: run-fence_active_random_full

run-fence_active_random_full:
	@mkdir -p $(DV_FULL_OBJ)
	@flock $(DV_FULL_OBJ)/.lock $(MAKE) --no-print-directory $(DV_FULL_BIN) \
	  || { echo "TEST FAILED fence_active_random_full: testbench build error"; exit 1; }
	@mkdir -p $(COV_DATA)
	@log=$(DV_FULL_OBJ)-fence_active_random-$(SEED).txt; \
	  $(DV_FULL_BIN) +TEST=fence_active_random +SEED=$(SEED) +TIMEOUT=2000000 \
	    +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    $(call COV_RUN,fence_active_random_full-$(SEED)) > $$log 2>&1; \
	  status=$$?; \
	  grep -E '^RESULT ' $$log | sed 's/^RESULT fence_active_random:/RESULT fence_active_random_full:/'; \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED fence_active_random$$' $$log; then \
	    echo "TEST PASSED fence_active_random_full"; exit 0; \
	  fi; \
	  grep -E 'ERROR|%Error|%Fatal' $$log | head -n 10; \
	  echo "TEST FAILED fence_active_random_full: see $$log"; exit 1
