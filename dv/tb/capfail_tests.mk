# ============================================================================
# capfail_tests.mk : repacks aborted for capacity under random traffic
# ============================================================================
# The test lives in dv/tb/tb_capfail_tests.svh, which tb_top.sv includes.
# This file is read before tb.mk, so the binary is named from BUILD here.
# The test runs only seeded, as tb_capfail_random_s<seed>.

TB_CAPFAIL_SEEDS := 1 2 3 4 5 6 7 8
TB_CAPFAIL_RUNS  := $(addprefix capfail_random_s,$(TB_CAPFAIL_SEEDS))

TESTS += $(addprefix tb_,$(TB_CAPFAIL_RUNS))

$(BUILD)/tb/top/tb_top: dv/tb/tb_capfail_tests.svh

$(addprefix test-tb_,$(TB_CAPFAIL_RUNS)): test-tb_capfail_random_s%: $(BUILD)/tb/top/tb_top
	$(BUILD)/tb/top/tb_top $(VL_RUN_ARGS) +test=tb_capfail_random +seed=$*
