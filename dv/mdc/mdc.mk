# ============================================================================
# mdc.mk : svr_mdc unit tests
# ============================================================================

MDC_TESTS := mdc_random mdc_random_err mdc_hit_miss mdc_evict mdc_nack mdc_fill_err mdc_wb_err \
             mdc_walk_clear mdc_poison mdc_poison_addr mdc_update_rate mdc_reset mdc_random_int mdc_wb_order \
             mdc_walk_traffic mdc_wb_err_remiss mdc_clear_traffic mdc_poison_fill_err \
             mdc_stall_same_page mdc_tier_place mdc_tier_frame_claim mdc_tier_take_hide mdc_tier_append_order mdc_tier_capfail_page mdc_tier_capfail_edge mdc_tier_engine mdc_tier_commit_poison \
             mdc_tier_clear_locked mdc_tier_age mdc_tier_age_fetch_err mdc_tier_hot mdc_tier_pipe_stall mdc_tier_copy_pend \
             mdc_poison_fetch_fail mdc_clear_pinned mdc_wb_err_turns \
             mdc_issue_host_first mdc_issue_move_time mdc_replay_order \
             mdc_fill_order mdc_nack_order mdc_resv_lapse mdc_resv_move mdc_resv_limit_change mdc_tier_promote_edge mdc_tier_zero_free
MDC_SRC   := $(shell cat rtl/svr_common.f rtl/svr_mdc.f) $(shell cat rtl/svr_common_chk.f) \
             $(shell cat rtl/svr_mdc_chk.f) dv/mdc/tb_mdc.sv
MDC_BIN   := $(BUILD)/mdc/tb_mdc

TESTS += $(MDC_TESTS)

$(MDC_BIN): $(MDC_SRC) dv/mdc/tb_mdc_tests.svh dv/mdc/tb_mdc_tier.svh
	@mkdir -p $(BUILD)/mdc
	@$(VERILATOR) $(VL_SIM_FLAGS) -Idv/mdc --top-module tb_mdc --Mdir $(BUILD)/mdc -o tb_mdc \
	    $(MDC_SRC) > $(BUILD)/mdc/build.log 2>&1 \
	    || { tail -40 $(BUILD)/mdc/build.log; echo "TEST FAILED: mdc: build"; exit 1; }

$(addprefix test-,$(MDC_TESTS)): test-%: $(MDC_BIN)
	$(MDC_BIN) $(VL_RUN_ARGS) +test=$*

# Random traffic again with the RAM wrappers tiled from the ASAP7 macro models
MDC_ASAP7_BIN := $(BUILD)/mdc/asap7/tb_mdc

TESTS += mdc_random_asap7

$(MDC_ASAP7_BIN): $(MDC_SRC) dv/mdc/tb_mdc_tests.svh dv/mdc/tb_mdc_tier.svh
	@mkdir -p $(BUILD)/mdc/asap7
	@$(VERILATOR) $(VL_SIM_FLAGS) -DSVR_ASAP7_MACROS -Idv/mdc --top-module tb_mdc \
	    --Mdir $(BUILD)/mdc/asap7 -o tb_mdc $(MDC_SRC) $(shell cat rtl/svr_asap7_models.f) \
	    > $(BUILD)/mdc/asap7/build.log 2>&1 \
	    || { tail -40 $(BUILD)/mdc/asap7/build.log; echo "TEST FAILED: mdc_random_asap7: build"; exit 1; }

test-mdc_random_asap7: $(MDC_ASAP7_BIN)
	$(MDC_ASAP7_BIN) $(VL_RUN_ARGS) +test=mdc_random
