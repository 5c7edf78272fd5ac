# ============================================================================
# lowhigh_tests.mk : sweep rest with the low watermark above the high
# ============================================================================
# The tests live in dv/tb/tb_lowhigh_tests.svh, which tb_top.sv includes.
# This file is read before tb.mk, so the binary is named from BUILD here.

TB_LOWHIGH_TESTS := sweep_low_above_high sweep_low_above_high_wake

TESTS += $(addprefix tb_,$(TB_LOWHIGH_TESTS))

$(BUILD)/tb/top/tb_top: dv/tb/tb_lowhigh_tests.svh

$(addprefix test-tb_,$(TB_LOWHIGH_TESTS)): test-tb_%: $(BUILD)/tb/top/tb_top
	$(BUILD)/tb/top/tb_top $(VL_RUN_ARGS) +test=tb_$*
