# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL       := /bin/bash
export TMPDIR := /tmp
BUILD       ?= build
VERILATOR   ?= bash scripts/verilator.sh
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= $(shell nproc)

# Simulation builds: assertions on, random initial state, no -march=native
VL_SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -Irtl/common -Idv/common \
                -CFLAGS "-O1 -std=c++17" --output-split 20000
VL_RUN_ARGS  := +verilator+rand+reset+2

# Unit and top-level tests register themselves in TESTS through dv/*/*.mk
TESTS :=
include $(wildcard dv/*/*.mk)
include $(wildcard model/model.mk)
include $(wildcard formal/formal.mk)

.PHONY: all ci lint test elab model synth synth-unit pnr mutants clean $(addprefix test-,$(TESTS))

all: lint test elab

# ----------------------------------------------------------------------------
# lint
# ----------------------------------------------------------------------------
lint:
	@bash scripts/lint.sh

# ----------------------------------------------------------------------------
# test
# ----------------------------------------------------------------------------
# The top-level testbench is built once, ahead of its tests, which then run
# side by side
test: tb-build
	@TEST_PAR_GROUPS=tb bash scripts/run_tests.sh $(TESTS)

# ----------------------------------------------------------------------------
# elab
# ----------------------------------------------------------------------------
elab:
	@bash scripts/elab.sh

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# ci: the README's test command
# ----------------------------------------------------------------------------
ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) elab
	$(MAKE) mutants

# ----------------------------------------------------------------------------
# synth: full design through the flow's synthesis, setup timing at WC
# ----------------------------------------------------------------------------
synth:
	syn/flow.sh svr_imc rtl/svr_imc.f synth
	syn/flow.sh svr_imc rtl/svr_imc.f timing

# One unit alone, for example make synth-unit UNIT=msch
synth-unit:
	@mkdir -p $(BUILD)/syn-unit
	@printf -- '-f rtl/svr_common.f\n-f rtl/svr_$(UNIT).f\n' > $(BUILD)/syn-unit/svr_$(UNIT).f
	FLOW_WORK=$(abspath $(BUILD))/syn-unit syn/flow.sh svr_$(UNIT) $(BUILD)/syn-unit/svr_$(UNIT).f synth
	FLOW_WORK=$(abspath $(BUILD))/syn-unit syn/flow.sh svr_$(UNIT) $(BUILD)/syn-unit/svr_$(UNIT).f timing

# ----------------------------------------------------------------------------
# mutants: the drawn one-line faults of every unit whose tests passed
# ----------------------------------------------------------------------------
mutants:
	python3 scripts/mutants.py run

# ----------------------------------------------------------------------------
# pnr: the flow to route, unit by unit, with its checks (outside CI)
# ----------------------------------------------------------------------------
pnr:
	bash syn/pnr.sh
