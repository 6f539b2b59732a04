# ============================================================================
# review.mk : top-level tests of the unused header fields
# ============================================================================

DV_TESTS += inv_set_ack_unaligned_addr unused_fields_random
