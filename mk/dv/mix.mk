# ============================================================================
# mix.mk : top-level tests of mixed traffic beside maintenance and errors
# ============================================================================

DV_TESTS += mix_maint_range_traffic mix_part_masks_traffic mix_fence_release_dma \
            mix_scrub_inject_traffic mix_backpressure_all mix_all_at_once
