# ============================================================================
# csr.mk : unit test of svr_csr
# ============================================================================

CSR_BUILD := $(BUILD)/csr
CSR_SRC   := $(shell cat rtl/svr_common.f rtl/svr_csr.f) rtl/csr/svr_csr_chk.sv dv/csr/tb_csr.sv
CSR_BIN   := $(CSR_BUILD)/obj/tb_csr

# Gate optimization is turned off for this testbench, where it takes about a
# minute of Verilator time for a test that runs in about a second
CSR_VL_FLAGS := -fno-gate

TESTS += csr

# Both headers are listed by name so that a constant missing from either
# one fails the comparison in the testbench.
$(CSR_BIN): $(CSR_SRC) include/svr_regs.h include/svr_regs.svh dv/csr/regs_dump.c
	@mkdir -p $(CSR_BUILD)
	grep -E '^#define SVR_[A-Z0-9_]+ ' include/svr_regs.h | awk '{print "P(" $$2 ");"}' \
	    > $(CSR_BUILD)/regs_list.inc
	grep -E '^localparam int unsigned SVR_' include/svr_regs.svh \
	    | awk '{print "check_const(\"" $$4 "\", " $$4 ");"}' > $(CSR_BUILD)/regs_list_sv.svh
	gcc -std=c99 -Wall -Wextra -Werror -Iinclude -I$(CSR_BUILD) dv/csr/regs_dump.c \
	    -o $(CSR_BUILD)/regs_dump \
	    || { echo "TEST FAILED: csr: build"; exit 1; }
	$(CSR_BUILD)/regs_dump > $(CSR_BUILD)/regs_c.txt
	$(VERILATOR) $(VL_SIM_FLAGS) $(CSR_VL_FLAGS) -Iinclude -I$(CSR_BUILD) --top-module tb_csr \
	    --Mdir $(CSR_BUILD)/obj -o tb_csr $(CSR_SRC) > $(CSR_BUILD)/build.log 2>&1 \
	    || { tail -40 $(CSR_BUILD)/build.log; echo "TEST FAILED: csr: build"; exit 1; }

test-csr: $(CSR_BIN)
	$(CSR_BIN) $(VL_RUN_ARGS) +regs_c=$(CSR_BUILD)/regs_c.txt
