# ============================================================================
# review_tests.mk : top-level tests of the design review cases
# ============================================================================

TB_REVIEW_TESTS := tier_inplace_forms tier_wb_err tier_fill_err tier_incompressible \
                   partial_read_stream throttled_aw tier_repack_rr tier_late_write \
                   tier_quota_lap tier_inplace_cross
