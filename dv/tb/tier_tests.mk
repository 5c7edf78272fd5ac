# ============================================================================
# tier_tests.mk : top-level tests of tiered mode
# ============================================================================

TB_TIER_TESTS := tier_first_write tier_frame_reuse tier_quota_park tier_slots_repack \
                 tier_rsv_quota_change tier_rsv_refuse tier_stack_err tier_free_push \
                 tier_repack_at_quota tier_chunk_halves tier_grow_read tier_promote_demote \
                 tier_quota_mid_repack tier_copy_slverr tier_mode_change tier_move_writes \
                 tier_random tier_cx_late_write tier_cx_stalled_slot tier_r31 \
                 tier_r31_clear tier_r33 tier_grow_inflight tier_promote_pending \
                 tier_quota_drop_repack tier_dest_slverr tier_commit_move tier_move_hold \
                 tier_r31_midclear tier_r33_sweep tier_r34
