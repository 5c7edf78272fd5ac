# ============================================================================
# msch.mk : svr_msch unit tests
# ============================================================================

MSCH_TESTS := msch_random msch_backpressure msch_fwd msch_merge msch_watermark msch_drain \
              msch_runs msch_dr6 msch_credit msch_reserve msch_slverr msch_stream msch_reset \
              msch_merge_stream msch_fwd_launch msch_fwd_fair msch_fwd_slverr msch_aw_w \
              msch_age msch_prio msch_two_beat msch_lanes msch_lanes_slow msch_wr_ranges \
              msch_post_order msch_post_merge msch_post_hold msch_post_slverr msch_post_full \
              msch_post_ring \
              msch_copy_lanes \
              msch_excess_rr msch_ready_flops
MSCH_SRC   := $(shell cat rtl/svr_common.f rtl/svr_msch.f) \
              $(shell cat rtl/svr_common_chk.f rtl/svr_msch_chk.f) \
              dv/common/svr_ddr_model.sv dv/msch/tb_msch.sv
MSCH_BIN   := $(BUILD)/msch/tb_msch

TESTS += $(MSCH_TESTS)

$(MSCH_BIN): $(MSCH_SRC) dv/msch/tb_msch_tests.svh
	@mkdir -p $(BUILD)/msch
	$(VERILATOR) $(VL_SIM_FLAGS) -Idv/msch --top-module tb_msch \
	    --Mdir $(BUILD)/msch -o tb_msch $(MSCH_SRC) > $(BUILD)/msch/build.log 2>&1 \
	    || { tail -40 $(BUILD)/msch/build.log; echo "TEST FAILED: msch: build"; exit 1; }

$(addprefix test-,$(MSCH_TESTS)): test-%: $(MSCH_BIN)
	$(MSCH_BIN) $(VL_RUN_ARGS) +test=$*
