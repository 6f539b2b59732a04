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

# run-fence_active_random_full runs it on the full-size testbench binary
# (mk/dv/maint_regs.mk). Each release sweep takes about 45,000 cycles there,
# so the watchdog is moved. Not in TESTS.
DV_FULL_TIMEOUT_fence_active_random := 2000000
