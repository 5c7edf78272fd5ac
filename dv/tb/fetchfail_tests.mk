# ============================================================================
# fetchfail_tests.mk : rest and completion under failing descriptor fetches
# ============================================================================
# The tests live in dv/tb/tb_fetchfail_tests.svh, which tb_top.sv includes.
# This file is read before tb.mk, so the binary is named from BUILD here.

TB_FETCHFAIL_TESTS := fetchfail_demote fetchfail_mixed fetchfail_forced fetchfail_repack \
                      fetchfail_promote fetchfail_two_part fetchfail_intermittent

TESTS += $(addprefix tb_,$(TB_FETCHFAIL_TESTS))

$(BUILD)/tb/top/tb_top: dv/tb/tb_fetchfail_tests.svh

$(addprefix test-tb_,$(TB_FETCHFAIL_TESTS)): test-tb_%: $(BUILD)/tb/top/tb_top
	$(BUILD)/tb/top/tb_top $(VL_RUN_ARGS) +test=tb_$*
