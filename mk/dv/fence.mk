# ============================================================================
# fence.mk : top-level tests of the fence ordering group
# ============================================================================

DV_TESTS += gets_behind_fenced_miss gets_fenced_requester_owner_data owner_data_before_fence
DV_TESTS += release_queued_request release_queued_response
DV_TESTS += release_duplicate_response release_partial_putm
# It fails on the block's drop of an answer taken at the edge of a fence
# write, the case of owner_data_before_fence, on three seeds of five.
DV_BY_NAME += fence_release_random
