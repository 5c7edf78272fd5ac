# ============================================================================
# formal.mk : unit proofs and their simulation checks
# ============================================================================

HAZ_SVA_SRC := rtl/common/svr_pkg.sv rtl/hif/svr_hif_ffs.sv rtl/hif/svr_hif_pick.sv \
               rtl/hif/svr_hif_haz.sv formal/svr_hif_haz_prop.sv formal/tb_haz_sva.sv
HAZ_SVA_BIN := $(BUILD)/formal/haz_sva/Vtb_haz_sva

# The simulation form runs at full size with every test
TESTS += haz_sva

$(HAZ_SVA_BIN): $(HAZ_SVA_SRC)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_haz_sva -Mdir $(BUILD)/formal/haz_sva \
	  -o Vtb_haz_sva $(HAZ_SVA_SRC)

test-haz_sva: $(HAZ_SVA_BIN)
	$(HAZ_SVA_BIN) $(VL_RUN_ARGS) +SEED=1

# Sweep rest properties at full size with random episodes
SWEEP_SVA_SRC := rtl/common/svr_pkg.sv rtl/tier/svr_tier_pkg.sv rtl/tier/svr_tier_sweep.sv \
                 rtl/tier/svr_tier_sweep_chk.sv formal/tier/svr_tier_sweep_prop.sv \
                 formal/tier/tb_sweep_rest_sva.sv
SWEEP_SVA_BIN := $(BUILD)/formal/sweep_rest_sva/Vtb_sweep_rest_sva

TESTS += sweep_rest_sva

$(SWEEP_SVA_BIN): $(SWEEP_SVA_SRC)
	$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb_sweep_rest_sva -Mdir $(BUILD)/formal/sweep_rest_sva \
	  -o Vtb_sweep_rest_sva $(SWEEP_SVA_SRC)

test-sweep_rest_sva: $(SWEEP_SVA_BIN)
	$(SWEEP_SVA_BIN) $(VL_RUN_ARGS) +SEED=1

# The proofs of CI, one after another
.PHONY: formal
formal:
	bash formal/run_formal.sh
	bash formal/alloc/run_alloc_formal.sh
	bash formal/qos/run_qos_formal.sh
	bash formal/mdc/run_mdc_formal.sh
	bash formal/tier/run_tier_formal.sh

# Bounded check at four read and two write trackers, about 20 minutes
.PHONY: formal-large
formal-large:
	bash formal/run_formal.sh large

# Allocator ownership and conservation, bounded
.PHONY: formal-alloc
formal-alloc:
	bash formal/alloc/run_alloc_formal.sh

# Regulator minimum grant
.PHONY: formal-qos
formal-qos:
	bash formal/qos/run_qos_formal.sh

# Host-first issue of the descriptor cache
.PHONY: formal-mdc
formal-mdc:
	bash formal/mdc/run_mdc_formal.sh

# Rest of the undisturbed sweep
.PHONY: formal-tier
formal-tier:
	bash formal/tier/run_tier_formal.sh
