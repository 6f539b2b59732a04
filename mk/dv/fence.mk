# ============================================================================
# fence.mk : top-level tests of the fence ordering group
# ============================================================================

DV_TESTS += gets_behind_fenced_miss gets_fenced_requester_owner_data
DV_TESTS += release_queued_request release_queued_response
DV_TESTS += release_duplicate_response release_partial_putm
# Under its load the reference model spends minutes per DMA write ack on
# the closure of its hypotheses, so one run does not fit the CI time.
DV_BY_NAME += fence_release_random
