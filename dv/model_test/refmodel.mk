# ============================================================================
# refmodel.mk : reference model unit test
# ============================================================================

REFMODEL_CC     ?= gcc
REFMODEL_CFLAGS := -std=c11 -O1 -Wall -Wextra -Werror -Idv/model
REFMODEL_SRCS   := dv/model/svr_format.c dv/model/svr_desc.c dv/model/svr_sb.c \
                   dv/model/svr_walk.c
REFMODEL_TEST   := dv/model_test/refmodel_test.c dv/model_test/refmodel_sb_test.c \
                   dv/model_test/refmodel_tier_test.c

TESTS += refmodel

test-refmodel:
	@mkdir -p $(BUILD)/refmodel/unit
	$(REFMODEL_CC) $(REFMODEL_CFLAGS) -o $(BUILD)/refmodel/unit/refmodel_test $(REFMODEL_SRCS) $(REFMODEL_TEST)
	$(BUILD)/refmodel/unit/refmodel_test

# DPI glue, built with Verilator
REFMODEL_DPI_SRCS := $(abspath dv/model/svr_format.c dv/model/svr_desc.c dv/model/svr_dpi.c \
                       dv/model/svr_sb.c dv/model/svr_walk.c dv/model/svr_sb_dpi.c)

TESTS += refmodel_dpi

test-refmodel_dpi:
	@mkdir -p $(BUILD)/refmodel/dpi
	$(VERILATOR) $(VL_SIM_FLAGS) -Idv/model --top-module refmodel_dpi_tb \
	  --Mdir $(BUILD)/refmodel/dpi -o refmodel_dpi_tb \
	  dv/model_test/refmodel_dpi_tb.sv $(REFMODEL_DPI_SRCS)
	$(BUILD)/refmodel/dpi/refmodel_dpi_tb $(VL_RUN_ARGS)
