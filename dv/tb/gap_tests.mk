# ============================================================================
# gap_tests.mk : directed top-level tests of tiered-mode rules
# ============================================================================

TB_GAP_TESTS := gap_no_access gap_watermarks gap_hotness gap_refusals gap_clear gap_owner \
                gap_bg_cost gap_ring_err gap_tier_mix
