# =====================================================================
# port_tests.mk : host-port admission, readiness and completion tests
# =====================================================================
# The tests live in dv/tb/tb_port_tests.svh, which tb_top.sv includes.
# tb_port_write_drain takes +drain_bound=<cycles> (2000 by default).

TB_PORT_TESTS := port_admission port_ready_reset port_merge port_fetch_fail \
                 port_split_burst port_write_drain

TESTS += $(addprefix tb_,$(TB_PORT_TESTS))

$(BUILD)/tb/top/tb_top: dv/tb/tb_port_tests.svh

$(addprefix test-tb_,$(TB_PORT_TESTS)): test-tb_%: $(BUILD)/tb/top/tb_top
	$(BUILD)/tb/top/tb_top $(VL_RUN_ARGS) +test=tb_$*
