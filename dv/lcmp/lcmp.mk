# ============================================================================
# lcmp.mk : svr_lcmp unit tests
# ============================================================================

LCMP_TESTS := lcmp_directed lcmp_random lcmp_backpressure lcmp_stall lcmp_toggle lcmp_reset
LCMP_MODEL := $(abspath dv/model/svr_format.c dv/model/svr_desc.c dv/model/svr_dpi.c)
LCMP_SRC   := $(shell cat rtl/svr_common.f rtl/svr_lcmp.f) \
              $(shell cat rtl/svr_common_chk.f) rtl/lcmp/svr_lcmp_chk.sv dv/lcmp/tb_lcmp.sv
LCMP_BIN   := $(BUILD)/lcmp/tb_lcmp

TESTS += $(LCMP_TESTS)

$(LCMP_BIN): $(LCMP_SRC) $(LCMP_MODEL) dv/lcmp/svr_line_gen.svh dv/model/svr_model_dpi.svh
	@mkdir -p $(BUILD)/lcmp
	@$(VERILATOR) $(VL_SIM_FLAGS) -Idv/model -Idv/lcmp --top-module tb_lcmp \
	    --Mdir $(BUILD)/lcmp -o tb_lcmp $(LCMP_SRC) $(LCMP_MODEL) > $(BUILD)/lcmp/build.log 2>&1 \
	    || { tail -40 $(BUILD)/lcmp/build.log; echo "TEST FAILED: lcmp: build"; exit 1; }

$(addprefix test-,$(LCMP_TESTS)): test-%: $(LCMP_BIN)
	$(LCMP_BIN) $(VL_RUN_ARGS) +test=$*
