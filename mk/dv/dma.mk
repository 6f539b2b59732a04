# ============================================================================
# dma.mk : top-level tests of the dma group
# ============================================================================

DV_TESTS += dma_write_line_before_burst_end fence_release_keeps_other_fenced \
            fence_after_fill_left_buffer dma_full_write_dirty_victim \
            dma_inv_timeout_silent_sharer dma_recall_owner_inv_ack \
            dma_recall_timeout_silent_owner
