# ============================================================================
# config.mk : OpenROAD flow configuration, ASAP7
# ============================================================================
# DESIGN selects the top (svr_imc, or one unit such as svr_lcmp); FILES is
# the expanded file list, both passed by syn/flow.sh.

export PLATFORM            = asap7
export DESIGN_NAME         = $(DESIGN)
export DESIGN_NICKNAME     = $(DESIGN)
export VERILOG_FILES       = $(FILES)
export VERILOG_INCLUDE_DIRS = $(REPO)/rtl/common
# SVR_LAYOUT=1 (make pnr, make gate) builds the reduced layout sizes
export VERILOG_DEFINES     = -DSVR_ASAP7_MACROS $(if $(filter 1,$(SVR_LAYOUT)),-DSVR_LAYOUT)
export SDC_FILE            = $(REPO)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      :=

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros behind svr_ram_1p and svr_ram_1r1w
MACROS                     = fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 fakeram7_64x256 \
                             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# Floorplan and repair settings, overridable per unit from the environment
export CORE_UTILIZATION        ?= 40
export PLACE_DENSITY           ?= 0.55
export SKIP_INCREMENTAL_REPAIR ?= 0

# Hold is repaired to a small positive margin on estimated parasitics, so
# that the few picoseconds the routed extraction adds stay covered
export HOLD_SLACK_MARGIN       ?= 8

# Routing state and per-corner slack, written after the final report
export POST_FINAL_REPORT_TCL = $(REPO)/syn/corners.tcl

# Arrays over 4,096 bits are behind the RAM wrappers, except the descriptor
# update buffer, which is flops by design.
export SYNTH_MEMORY_MAX_BITS = 8192
export SYNTH_SLANG_ARGS    = --unroll-limit=65536
