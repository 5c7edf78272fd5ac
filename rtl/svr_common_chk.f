rtl/common/svr_rst_sync_chk.sv
rtl/common/svr_fifo_chk.sv
rtl/common/svr_rr_arb_chk.sv
rtl/common/svr_ram_1p_chk.sv
rtl/common/svr_ram_1r1w_chk.sv
