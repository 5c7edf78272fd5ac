# ============================================================================
# qos_tests.mk : top-level tests of the regulator and the tiered targets
# ============================================================================

TB_QOS_TESTS := qos_isolation qos_isolation_bg tier_latency qos_change qos_bg
