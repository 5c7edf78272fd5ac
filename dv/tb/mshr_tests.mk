# ============================================================================
# mshr_tests.mk : MSHR limits rewritten under traffic
# ============================================================================
# The tests live in dv/tb/tb_mshr_tests.svh, which tb_top.sv includes.
# This file is read before tb.mk, so the binary is named from BUILD here.
# The test runs only seeded, as tb_mshr_rewrite_s<seed>.

TB_MSHR_TESTS := mshr_rewrite
TB_MSHR_SEEDS := 1 2 3 4
TB_MSHR_RUNS  := $(foreach test,$(TB_MSHR_TESTS),$(foreach seed,$(TB_MSHR_SEEDS),$(test)_s$(seed)))

TESTS += $(addprefix tb_,$(TB_MSHR_RUNS))

$(BUILD)/tb/top/tb_top: dv/tb/tb_mshr_tests.svh

$(addprefix test-tb_,$(TB_MSHR_RUNS)): test-tb_%: $(BUILD)/tb/top/tb_top
	$(BUILD)/tb/top/tb_top $(VL_RUN_ARGS) +test=tb_$(patsubst %_$(lastword $(subst _, ,$*)),%,$*) \
	  +seed=$(subst s,,$(lastword $(subst _, ,$*)))
