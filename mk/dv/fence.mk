# ============================================================================
# fence.mk : top-level tests of the fence ordering group
# ============================================================================

DV_TESTS += gets_behind_fenced_miss gets_fenced_requester_owner_data owner_data_before_fence
DV_TESTS += release_queued_request release_queued_response
DV_TESTS += release_duplicate_response release_partial_putm
DV_TESTS += fence_release_random
DV_TESTS += fence_answer_before_window fence_answer_in_window fence_answer_after_fence
DV_TESTS += fence_rsp_under_load fence_getm_rsp_under_load
