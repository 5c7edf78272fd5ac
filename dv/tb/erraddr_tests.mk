# =====================================================================
# erraddr_tests.mk : error log address and count tests
# =====================================================================
# The tests live in dv/tb/tb_erraddr_tests.svh, which tb_top.sv includes.
# This file is read before tb.mk, so the binary is named from BUILD here.

TB_ERRADDR_TESTS := erraddr_host_write erraddr_codes erraddr_count

TESTS += $(addprefix tb_,$(TB_ERRADDR_TESTS))

$(BUILD)/tb/top/tb_top: dv/tb/tb_erraddr_tests.svh

$(addprefix test-tb_,$(TB_ERRADDR_TESTS)): test-tb_%: $(BUILD)/tb/top/tb_top
	$(BUILD)/tb/top/tb_top $(VL_RUN_ARGS) +test=tb_$*
