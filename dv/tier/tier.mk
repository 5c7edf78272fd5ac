# ============================================================================
# tier.mk : svr_tier unit tests
# ============================================================================

TIER_TESTS := tier_ring_basic tier_ring_onchip tier_ring_full tier_ring_wrap tier_sweep_watermark \
              tier_age_demote tier_stale tier_zero_free tier_force_lap tier_promo_dup \
              tier_ring_err tier_lap_count tier_region_hold tier_random tier_force_promote \
              tier_lapfail_fresh tier_dem_tokens tier_lap_park tier_lap_pulses tier_dem_wait \
              tier_lap_bound tier_promo_discard tier_idle tier_promo_waiter \
              tier_hold_bound tier_dem_short tier_sweep_laps tier_sweep_low tier_clear_low \
              tier_sweep_rest tier_sweep_rest_fetch_err tier_sweep_low_above_high tier_fill_answers \
              tier_hold_drain
TIER_SRC   := $(shell cat rtl/svr_common.f rtl/svr_tier.f) $(shell cat rtl/svr_common_chk.f) \
              $(shell cat rtl/svr_tier_chk.f) dv/tier/tb_tier_copy.sv dv/tier/tb_tier.sv
TIER_BIN   := $(BUILD)/tier/tb_tier

TESTS += $(TIER_TESTS)

$(TIER_BIN): $(TIER_SRC) dv/tier/tb_tier_tests.svh
	@mkdir -p $(BUILD)/tier
	@$(VERILATOR) $(VL_SIM_FLAGS) -Idv/tier --top-module tb_tier --Mdir $(BUILD)/tier -o tb_tier \
	    $(TIER_SRC) > $(BUILD)/tier/build.log 2>&1 \
	    || { tail -40 $(BUILD)/tier/build.log; echo "TEST FAILED: tier: build"; exit 1; }

$(addprefix test-,$(TIER_TESTS)): test-%: $(TIER_BIN)
	$(TIER_BIN) $(VL_RUN_ARGS) +test=$*

# The same testbench with the copy engine of rtl/move in place of the
# behavioural one, while that engine's file list is present
ifneq ($(wildcard rtl/svr_move.f),)
TIER_ENG_TESTS := tier_engine_sweep_watermark tier_engine_age_demote tier_engine_stale \
                  tier_engine_zero_free tier_engine_force_lap tier_engine_promo_dup \
                  tier_engine_force_promote tier_engine_region_hold tier_engine_random \
                  tier_engine_lap_pulses tier_engine_dem_wait tier_engine_promo_discard \
                  tier_engine_idle tier_engine_promo_waiter tier_engine_dem_short \
                  tier_engine_sweep_low tier_engine_sweep_low_above_high \
                  tier_engine_hold_drain
TIER_ENG_SRC   := $(shell cat rtl/svr_common.f rtl/svr_lcmp.f rtl/svr_ldec.f rtl/svr_move.f \
                  rtl/svr_tier.f) $(shell cat rtl/svr_common_chk.f) $(shell cat rtl/svr_tier_chk.f) \
                  $(filter rtl/move/%,$(shell cat rtl/svr_move_chk.f 2>/dev/null)) dv/tier/tb_tier.sv
TIER_ENG_BIN   := $(BUILD)/tier/engine/tb_tier

TESTS += $(TIER_ENG_TESTS)

$(TIER_ENG_BIN): $(TIER_ENG_SRC) dv/tier/tb_tier_tests.svh
	@mkdir -p $(BUILD)/tier/engine
	@$(VERILATOR) $(VL_SIM_FLAGS) -Idv/tier --top-module tb_tier --Mdir $(BUILD)/tier/engine \
	    -o tb_tier $(TIER_ENG_SRC) > $(BUILD)/tier/engine/build.log 2>&1 \
	    || { tail -40 $(BUILD)/tier/engine/build.log; echo "TEST FAILED: tier_engine: build"; exit 1; }

$(addprefix test-,$(TIER_ENG_TESTS)): test-tier_engine_%: $(TIER_ENG_BIN)
	$(TIER_ENG_BIN) $(VL_RUN_ARGS) +test=tier_$* +engine
endif

# Random traffic again with the RAM wrappers tiled from the ASAP7 macro models
TIER_ASAP7_BIN := $(BUILD)/tier/asap7/tb_tier

TESTS += tier_random_asap7

$(TIER_ASAP7_BIN): $(TIER_SRC) dv/tier/tb_tier_tests.svh
	@mkdir -p $(BUILD)/tier/asap7
	@$(VERILATOR) $(VL_SIM_FLAGS) -DSVR_ASAP7_MACROS -Idv/tier --top-module tb_tier \
	    --Mdir $(BUILD)/tier/asap7 -o tb_tier $(TIER_SRC) $(shell cat rtl/svr_asap7_models.f) \
	    > $(BUILD)/tier/asap7/build.log 2>&1 \
	    || { tail -40 $(BUILD)/tier/asap7/build.log; echo "TEST FAILED: tier_random_asap7: build"; exit 1; }

test-tier_random_asap7: $(TIER_ASAP7_BIN)
	$(TIER_ASAP7_BIN) $(VL_RUN_ARGS) +test=tier_random +name=tier_random_asap7
