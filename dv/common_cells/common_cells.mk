# ============================================================================
# common_cells.mk : unit test of the common cells
# ============================================================================

COMMON_CELLS_SRC := $(shell cat rtl/svr_common.f rtl/svr_common_chk.f) \
                    dv/common_cells/tb_common_cells.sv
COMMON_CELLS_ASAP7_SRC := $(COMMON_CELLS_SRC) $(shell cat rtl/svr_asap7_models.f)

TESTS += common_cells common_cells_asap7

test-common_cells:
	@mkdir -p $(BUILD)/common_cells
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_common_cells --Mdir $(BUILD)/common_cells \
	    -o tb_common_cells $(COMMON_CELLS_SRC) > $(BUILD)/common_cells/build.log 2>&1 \
	    || { tail -40 $(BUILD)/common_cells/build.log; echo "TEST FAILED: common_cells: build"; exit 1; }
	$(BUILD)/common_cells/tb_common_cells $(VL_RUN_ARGS)

# Same test with the wrappers tiled from the ASAP7 macro models
test-common_cells_asap7:
	@mkdir -p $(BUILD)/common_cells_asap7
	$(VERILATOR) $(VL_SIM_FLAGS) -DSVR_ASAP7_MACROS --top-module tb_common_cells \
	    --Mdir $(BUILD)/common_cells_asap7 -o tb_common_cells $(COMMON_CELLS_ASAP7_SRC) \
	    > $(BUILD)/common_cells_asap7/build.log 2>&1 \
	    || { tail -40 $(BUILD)/common_cells_asap7/build.log; echo "TEST FAILED: common_cells_asap7: build"; exit 1; }
	$(BUILD)/common_cells_asap7/tb_common_cells $(VL_RUN_ARGS)
