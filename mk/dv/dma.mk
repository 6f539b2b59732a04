# ============================================================================
# dma.mk : top-level tests of the dma group
# ============================================================================

DV_TESTS += dma_write_line_before_burst_end fence_release_keeps_other_fenced \
            fence_after_fill_left_buffer dma_full_write_dirty_victim
