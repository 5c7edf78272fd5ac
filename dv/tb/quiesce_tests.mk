# ============================================================================
# quiesce_tests.mk : rest after host traffic
# ============================================================================
# The tests live in dv/tb/tb_quiesce_tests.svh, which tb_top.sv includes.
# This file is read before tb.mk, so the binary is named from BUILD here.

TB_QUIESCE_TESTS := quiesce_incompressible quiesce_class2 quiesce_ring_err quiesce_rearm \
                    quiesce_fetch_fail

TESTS += $(addprefix tb_,$(TB_QUIESCE_TESTS))

$(BUILD)/tb/top/tb_top: dv/tb/tb_quiesce_tests.svh

$(addprefix test-tb_,$(TB_QUIESCE_TESTS)): test-tb_%: $(BUILD)/tb/top/tb_top
	$(BUILD)/tb/top/tb_top $(VL_RUN_ARGS) +test=tb_$*
