# ============================================================================
# alloc.mk : svr_alloc unit tests
# ============================================================================

ALLOC_TESTS := alloc_random alloc_reserve alloc_raise alloc_headroom alloc_halves alloc_push \
               alloc_spill_fill alloc_spill_err alloc_fill_err alloc_sync alloc_offer alloc_reset \
               alloc_random_err
ALLOC_SRC   := $(shell cat rtl/svr_common.f rtl/svr_alloc.f) $(shell cat rtl/svr_common_chk.f) \
               $(shell cat rtl/svr_alloc_chk.f) dv/alloc/tb_alloc.sv
ALLOC_BIN   := $(BUILD)/alloc/tb_alloc

TESTS += $(ALLOC_TESTS)

$(ALLOC_BIN): $(ALLOC_SRC) dv/alloc/tb_alloc_tests.svh
	@mkdir -p $(BUILD)/alloc
	@$(VERILATOR) $(VL_SIM_FLAGS) -Idv/alloc --top-module tb_alloc --Mdir $(BUILD)/alloc \
	    -o tb_alloc $(ALLOC_SRC) > $(BUILD)/alloc/build.log 2>&1 \
	    || { tail -40 $(BUILD)/alloc/build.log; echo "TEST FAILED: alloc: build"; exit 1; }

$(addprefix test-,$(ALLOC_TESTS)): test-%: $(ALLOC_BIN)
	$(ALLOC_BIN) $(VL_RUN_ARGS) +test=$*
