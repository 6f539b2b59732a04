# ============================================================================
# errlog.mk : top-level tests of the error log records
# ============================================================================

DV_TESTS += errlog_ingress errlog_fenced errlog_unexpected errlog_timeouts \
            errlog_axi_read errlog_axi_write errlog_write_lost_merge
