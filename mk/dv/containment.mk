# ============================================================================
# containment.mk : top-level tests of the containment group
# ============================================================================

DV_TESTS += fwd_timeout_silent_owner inv_timeout_silent_sharer fenced_agent_messages \
            egress_drain_within_limit egress_timeout_programmed error_burst_all_ports \
            dr18_early_inv_then_e_grant dr19_fenced_requester_owner_data \
            dr20_lost_copy_evict_reread dr21_write_fails_twice dr22_slow_drain \
            victim_dirty_s_two_acks duplicate_gets_shared_hit \
            duplicate_gets_valid_hit duplicate_gets_behind_full_set \
            duplicate_gets_at_quota duplicate_gets_crowded_slice \
            fwd_gets_owner_inv_ack
