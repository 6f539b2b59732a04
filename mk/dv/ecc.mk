# ============================================================================
# ecc.mk : top-level tests of the ecc group
# ============================================================================

DV_TESTS += ecc_tag_single dr23_tag_error_dirty_reread ecc_data_single_hit \
            ecc_data_double_hit ecc_dirty_victim_double ecc_dma_poison \
            ecc_scrub_latent ecc_scrub_traffic
