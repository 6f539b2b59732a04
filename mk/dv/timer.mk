# ============================================================================
# timer.mk : top-level tests of the forward timer start
# ============================================================================

DV_TESTS += timer_start_rsp_stall timer_start_fwd_hold
