# ============================================================================
# duplicate.mk : top-level tests of the duplicate request group
# ============================================================================

DV_TESTS += duplicate_gets_miss_in_tracker duplicate_getm_owner_forward \
            duplicate_gets_data_in_egress duplicate_putm_put_ack_held \
            duplicate_gets_put_ack_held duplicate_gets_same_cycle_as_data \
            gets_one_cycle_after_data getm_one_cycle_after_put_ack \
            duplicate_putm_same_cycle_as_data
